// Committed correction edges from the peeling unit

interface lsc_dec_corr_if;
  import lsc_dec_pkg::*;

  // One committed edge a beat: the layer whose results it changes (offset
  // from the window base), the seams of the slots whose results change, its
  // label, and the detector of the next window whose defect it flips
  logic       valid;
  logic       ready;
  win_count_t layer;
  logic       seam_a_valid;
  seam_t      seam_a;
  logic       seam_b_valid;
  seam_t      seam_b;
  label_t     label;
  logic       carry_valid;
  slot_t      carry_slot;

  modport peel(
      output valid,
      input ready,
      output layer,
      output seam_a_valid,
      output seam_a,
      output seam_b_valid,
      output seam_b,
      output label,
      output carry_valid,
      output carry_slot
  );
  modport commit(
      input valid,
      output ready,
      input layer,
      input seam_a_valid,
      input seam_a,
      input seam_b_valid,
      input seam_b,
      input label,
      input carry_valid,
      input carry_slot
  );
endinterface
