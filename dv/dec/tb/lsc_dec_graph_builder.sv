// Surface-code tile builder

package lsc_dec_graph_builder_pkg;
  import lsc_dec_pkg::*;
  import lsc_dec_tb_pkg::*;

  // A ZZ seam joins the top of patch lower to the bottom of patch upper, an XX
  // seam the right side of lower to the left side of upper
  typedef enum int {
    SeamZZ = 0,
    SeamXX = 1
  } seam_kind_e;

  typedef struct {
    int unsigned distance;
    int unsigned base;
  } patch_cfg_t;

  typedef struct {
    int unsigned lower;
    int unsigned upper;
    seam_kind_e  kind;
    int unsigned seam;
    int unsigned base;
  } seam_cfg_t;

  // One data qubit in the graph of one stabilizer type: a spatial edge between
  // slot_a and slot_b, or a boundary edge of slot_a
  typedef struct {
    int unsigned slot_a;
    int unsigned slot_b;
    bit          spatial;
    label_t      label;
    int          patch;
    int          seam;     // index into seams, -1 when the qubit is on no seam
  } mechanism_t;

  class lsc_dec_graph_builder;

    patch_cfg_t   patches[$];
    seam_cfg_t    seams[$];
    mechanism_t   mechanisms[$];
    graph_entry_t entry[NumSlots];
    slot_vec_t    used;

    function new();
      used = '0;
    endfunction

    // Patch of odd distance d on slots base to base + d*d - 2 (Z type first); returns its index
    function int add_patch(int unsigned distance, int unsigned base);
      return -1;
    endfunction

    // Seam of d + 1 slots from base between two patches of equal distance; returns its index
    function int add_seam(int unsigned lower, int unsigned upper, seam_kind_e kind,
                          int unsigned seam, int unsigned base);
      return -1;
    endfunction

    // Fill entry[] from the mechanisms
    function void build();
    endfunction

    // Slots of patch p
    function slot_vec_t patch_mask(int p);
      return '0;
    endfunction

    // Slots of seam index i
    function slot_vec_t seam_mask(int i);
      return '0;
    endfunction

    // Slots of every patch
    function slot_vec_t all_patches_mask();
      return '0;
    endfunction

  endclass

endpackage
