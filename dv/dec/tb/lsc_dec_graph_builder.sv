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

  // Stabilizer types; a Z stabilizer detects X errors
  typedef enum int {
    TypeZ = 0,
    TypeX = 1
  } stab_type_e;

  typedef struct {
    int unsigned distance;
    int unsigned base;
    int unsigned size;
  } patch_cfg_t;

  typedef struct {
    int unsigned lower;
    int unsigned upper;
    seam_kind_e  kind;
    int unsigned seam;
    int unsigned base;
    int unsigned size;
  } seam_cfg_t;

  // One data qubit in the graph of one stabilizer type: a spatial edge between
  // slot_a and slot_b, or a boundary edge of slot_a
  typedef struct {
    int unsigned slot_a;
    int unsigned slot_b;
    bit          spatial;
    label_t      label;
    int          patch;    // -1 for a data qubit of a seam
    int          seam;     // index into seams, -1 when the qubit touches no seam
  } mechanism_t;

  // Plaquette of a rotated lattice: rows a to a + 1, columns b to b + 1
  typedef struct {
    int         row;
    int         column;
    stab_type_e kind;
  } plaquette_t;

  class lsc_dec_graph_builder;

    patch_cfg_t   patches              [       $];
    seam_cfg_t    seams                [       $];
    mechanism_t   mechanisms           [       $];
    graph_entry_t entry                [NumSlots];
    slot_vec_t    used;
    slot_vec_t    seam_slots;
    int           slot_seam            [NumSlots];

    // Mechanism index of (patch, type, row, column), for seams to rewrite
    int           patch_mechanism[int];

    function new();
      used = '0;
      seam_slots = '0;
      foreach (slot_seam[s]) slot_seam[s] = 0;
      foreach (entry[s]) entry[s] = '0;
    endfunction

    // Checkerboard of every lattice here: Z where row + column is odd
    static function stab_type_e plaquette_type(int row, int column);
      return ((row + column) % 2 != 0) ? TypeZ : TypeX;
    endfunction

    // Plaquettes of a rows x columns rotated patch, Z type first
    static function void lattice(int rows, int columns, ref plaquette_t plaquettes[$]);
      plaquette_t found[$];
      plaquettes.delete();
      for (int a = -1; a < rows; a++)
      for (int b = -1; b < columns; b++) begin
        plaquette_t p;
        bit interior, top_bottom, left_right;
        p.row = a;
        p.column = b;
        p.kind = plaquette_type(a, b);
        interior = a >= 0 && a < rows - 1 && b >= 0 && b < columns - 1;
        top_bottom = (a == -1 || a == rows - 1) && b >= 0 && b < columns - 1 && p.kind == TypeX;
        left_right = (b == -1 || b == columns - 1) && a >= 0 && a < rows - 1 && p.kind == TypeZ;
        if (interior || top_bottom || left_right) found.push_back(p);
      end
      foreach (found[i]) if (found[i].kind == TypeZ) plaquettes.push_back(found[i]);
      foreach (found[i]) if (found[i].kind == TypeX) plaquettes.push_back(found[i]);
    endfunction

    // Plaquette holds data qubit (row, column)
    static function bit holds(plaquette_t p, int row, int column);
      return row >= p.row && row <= p.row + 1 && column >= p.column && column <= p.column + 1;
    endfunction

    static function int qubit_key(int patch, stab_type_e kind, int row, int column);
      return ((patch * 2 + int'(kind)) * 64 + row) * 64 + column;
    endfunction

    // Patch of odd distance d on slots base to base + d*d - 2 (Z type first); returns its index
    function int add_patch(int unsigned distance, int unsigned base);
      plaquette_t plaquettes[$];
      patch_cfg_t cfg;
      int         index;
      if (distance < 3 || distance % 2 == 0 || base + distance * distance - 1 > NumSlots) begin
        $error("patch of distance %0d at slot %0d does not fit", distance, base);
        return -1;
      end
      index = patches.size();
      cfg.distance = distance;
      cfg.base = base;
      cfg.size = distance * distance - 1;
      patches.push_back(cfg);
      lattice(distance, distance, plaquettes);
      foreach (plaquettes[i]) used[base+i] = 1'b1;

      // One mechanism per data qubit and stabilizer type
      for (int t = 0; t < 2; t++)
      for (int row = 0; row < distance; row++)
      for (int column = 0; column < distance; column++) begin
        mechanism_t m;
        int slots[$];
        foreach (plaquettes[i])
        if (int'(plaquettes[i].kind) == t && holds(plaquettes[i], row, column))
          slots.push_back(base + i);
        m.slot_a  = slots[0];
        m.slot_b  = slots.size() > 1 ? slots[1] : 0;
        m.spatial = slots.size() > 1;
        m.label   = '0;
        if (t == TypeZ && row == 0) m.label = label_t'({1'b1, 4'(2 * index + 1)});
        if (t == TypeX && column == 0) m.label = label_t'({1'b1, 4'(2 * index)});
        m.patch = index;
        m.seam = -1;
        patch_mechanism[qubit_key(index, stab_type_e'(t), row, column)] = mechanisms.size();
        mechanisms.push_back(m);
      end
      return index;
    endfunction

    // Repetition code of distance d on slots base to base + d - 2, one line of
    // checks between d data qubits. The boundary edge of the first check
    // carries the Z observable of the code's patch index.
    function int add_repetition(int unsigned distance, int unsigned base);
      patch_cfg_t cfg;
      int         index;
      if (distance < 2 || base + distance - 1 > NumSlots) begin
        $error("repetition code of distance %0d at slot %0d does not fit", distance, base);
        return -1;
      end
      index = patches.size();
      cfg.distance = distance;
      cfg.base = base;
      cfg.size = distance - 1;
      patches.push_back(cfg);
      for (int i = 0; i < distance - 1; i++) used[base+i] = 1'b1;

      // Data qubit q lies between checks q - 1 and q
      for (int q = 0; q < distance; q++) begin
        mechanism_t m;
        m.spatial = q > 0 && q < distance - 1;
        m.slot_a  = q == 0 ? base : base + q - 1;
        m.slot_b  = m.spatial ? base + q : 0;
        m.label   = q == 0 ? label_t'({1'b1, 4'(2 * index + 1)}) : '0;
        m.patch   = index;
        m.seam    = -1;
        mechanisms.push_back(m);
      end
      return index;
    endfunction

    // Seam of d + 1 slots from base between two patches of equal distance; returns its index
    function int add_seam(int unsigned lower, int unsigned upper, seam_kind_e kind,
                          int unsigned seam, int unsigned base);
      plaquette_t merged[$], own[$], seam_plaquettes[$];
      seam_cfg_t  cfg;
      stab_type_e seam_type;
      int d, rows, columns, index;
      d = patches[lower].distance;
      if (patches[upper].distance != d || seam == 0 || seam >= NumSeams) begin
        $error("seam %0d between patches %0d and %0d is not supported", seam, lower, upper);
        return -1;
      end
      index = seams.size();
      seam_type = kind == SeamZZ ? TypeZ : TypeX;
      rows = kind == SeamZZ ? 2 * d + 1 : d;
      columns = kind == SeamZZ ? d : 2 * d + 1;
      lattice(rows, columns, merged);
      lattice(d, d, own);

      // New plaquettes of the seam's type
      foreach (merged[i]) begin
        bit in_patch;
        if (merged[i].kind != seam_type) continue;
        in_patch = 0;
        foreach (own[j]) begin
          if (own[j].kind != merged[i].kind) continue;
          if (kind == SeamZZ && own[j].column == merged[i].column &&
              (own[j].row == merged[i].row || own[j].row + d + 1 == merged[i].row))
            in_patch = 1;
          if (kind == SeamXX && own[j].row == merged[i].row &&
              (own[j].column == merged[i].column || own[j].column + d + 1 == merged[i].column))
            in_patch = 1;
        end
        if (!in_patch) seam_plaquettes.push_back(merged[i]);
      end
      if (base + seam_plaquettes.size() > NumSlots) begin
        $error("seam %0d at slot %0d does not fit", seam, base);
        return -1;
      end
      cfg.lower = lower;
      cfg.upper = upper;
      cfg.kind  = kind;
      cfg.seam  = seam;
      cfg.base  = base;
      cfg.size  = seam_plaquettes.size();
      seams.push_back(cfg);
      foreach (seam_plaquettes[i]) begin
        used[base+i] = 1'b1;
        seam_slots[base+i] = 1'b1;
        slot_seam[base+i] = seam;
      end

      // Data qubits next to a seam plaquette
      for (int row = 0; row < rows; row++)
      for (int column = 0; column < columns; column++) begin
        int seam_hits[$];
        int patch, local_row, local_column;
        foreach (seam_plaquettes[i])
        if (holds(seam_plaquettes[i], row, column)) seam_hits.push_back(i);
        if (seam_hits.size() == 0) continue;

        // Patch and local position of the qubit, or the seam line itself
        patch = -1;
        local_row = row;
        local_column = column;
        if (kind == SeamZZ && row < d) patch = upper;
        if (kind == SeamZZ && row > d) begin
          patch = lower;
          local_row = row - d - 1;
        end
        if (kind == SeamXX && column < d) patch = lower;
        if (kind == SeamXX && column > d) begin
          patch = upper;
          local_column = column - d - 1;
        end

        if (patch < 0) begin
          mechanism_t m;
          m.slot_a = base + seam_hits[0];
          m.slot_b = seam_hits.size() > 1 ? base + seam_hits[1] : 0;
          m.spatial = seam_hits.size() > 1;
          m.label = '0;
          m.patch = -1;
          m.seam = index;
          mechanisms.push_back(m);
        end else begin
          int m;
          m = patch_mechanism[qubit_key(patch, seam_type, local_row, local_column)];
          if (mechanisms[m].spatial || seam_hits.size() != 1) begin
            $error("seam %0d: qubit (%0d, %0d) of patch %0d has too many stabilizers", seam,
                   local_row, local_column, patch);
            continue;
          end
          mechanisms[m].slot_b = base + seam_hits[0];
          mechanisms[m].spatial = 1;
          mechanisms[m].seam = index;
        end
      end
      return index;
    endfunction

    // Add listing of other to slot, with its label
    function void add_listing(int unsigned slot, int unsigned other, label_t label);
      for (int i = 0; i < NumNeighbors; i++) begin
        if (entry[slot].neighbor[i].present && entry[slot].neighbor[i].slot == slot_t'(other)) begin
          $error("slots %0d and %0d share two data qubits", slot, other);
          return;
        end
        if (!entry[slot].neighbor[i].present) begin
          entry[slot].neighbor[i].present = 1'b1;
          entry[slot].neighbor[i].slot = slot_t'(other);
          entry[slot].neighbor[i].label = label;
          return;
        end
      end
      $error("slot %0d has more than %0d neighbors", slot, NumNeighbors);
    endfunction

    // Fill entry[] from the mechanisms
    function void build();
      bit bnd_set[NumSlots];
      for (int s = 0; s < NumSlots; s++) begin
        entry[s]   = '0;
        bnd_set[s] = 0;
        if (!used[s]) continue;
        entry[s].valid = 1'b1;
        entry[s].fresh = seam_slots[s];
        entry[s].seam  = seam_t'(slot_seam[s]);
      end
      foreach (mechanisms[i]) begin
        mechanism_t m;
        m = mechanisms[i];
        if (m.spatial) begin
          add_listing(m.slot_a, m.slot_b, m.label);
          add_listing(m.slot_b, m.slot_a, m.label);
        end else begin
          if (bnd_set[m.slot_a] && entry[m.slot_a].bnd_label != m.label)
            $error("slot %0d has boundary edges with two labels", m.slot_a);
          entry[m.slot_a].bnd = 1'b1;
          entry[m.slot_a].bnd_label = m.label;
          bnd_set[m.slot_a] = 1;
        end
      end
    endfunction

    // Slots of patch p
    function slot_vec_t patch_mask(int p);
      slot_vec_t mask;
      mask = '0;
      for (int i = 0; i < patches[p].size; i++) mask[patches[p].base+i] = 1'b1;
      return mask;
    endfunction

    // Slots of seam index i
    function slot_vec_t seam_mask(int i);
      slot_vec_t mask;
      mask = '0;
      for (int k = 0; k < seams[i].size; k++) mask[seams[i].base+k] = 1'b1;
      return mask;
    endfunction

    // Slots of every patch
    function slot_vec_t all_patches_mask();
      slot_vec_t mask;
      mask = '0;
      foreach (patches[p]) mask |= patch_mask(p);
      return mask;
    endfunction

    // Patch of a slot; a seam slot counts to the lower patch of its seam, -1 when unused
    function int patch_of_slot(int unsigned slot);
      foreach (patches[p])
      if (slot >= patches[p].base && slot < patches[p].base + patches[p].size) return p;
      foreach (seams[i])
      if (slot >= seams[i].base && slot < seams[i].base + seams[i].size) return seams[i].lower;
      return -1;
    endfunction

    // Patch of a mechanism; a seam's own data qubit counts to the lower patch
    function int patch_of_mechanism(int unsigned m);
      if (mechanisms[m].patch >= 0) return mechanisms[m].patch;
      return seams[mechanisms[m].seam].lower;
    endfunction

    // Seam index of a seam number, -1 when none
    function int seam_index(int unsigned seam);
      foreach (seams[i]) if (seams[i].seam == seam) return i;
      return -1;
    endfunction

  endclass

endpackage
