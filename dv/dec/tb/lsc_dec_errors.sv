// Error injection with known truth

package lsc_dec_errors_pkg;
  import lsc_dec_pkg::*;
  import lsc_dec_tb_pkg::*;
  import lsc_dec_graph_builder_pkg::*;

  // True flip of one listed operation
  typedef struct {
    op_id_t   id;
    round_t   round;
    session_t session;
    bit       flip;
  } op_truth_t;

  // One injected error, by the patch it counts to
  typedef struct {
    int     patch;
    round_t round;
  } injected_t;

  // Operation listed in the round being formed
  typedef struct {
    bit          listed;
    op_id_t      id;
    int unsigned seam;
    bit          opens;
  } listed_op_t;

  class lsc_dec_errors;

    lsc_dec_graph_builder                    tile;

    // Truth
    op_truth_t                               op_truth          [     $];
    obs_vec_t                                obs_truth;
    int unsigned                             injected;
    injected_t                               error_log         [     $];

    // Stabilizer values and the controller's previous results
    slot_vec_t                               value;
    slot_vec_t                               previous_result;

    // Round being formed
    round_t                                  round;
    session_t                                session;
    slot_vec_t                               mask;
    listed_op_t                              ops               [NumCtx];
    int unsigned                             data_flips        [     $];
    slot_vec_t                               measurement_flips;
    logic                 [ErasureWords-1:0] erased;
    bit                                      lost;

    // Generator state; a local xorshift keeps draws equal in every simulator
    int unsigned                             state;

    function new(lsc_dec_graph_builder tile, int unsigned seed);
      this.tile = tile;
      state = seed == 0 ? 32'h1234_5678 : seed;
      obs_truth = '0;
      injected = 0;
      restart();
    endfunction

    // Uniform 32-bit draw
    function int unsigned draw();
      state ^= state << 13;
      state ^= state >> 17;
      state ^= state << 5;
      return state;
    endfunction

    // Draw below a bound
    function int unsigned draw_below(int unsigned bound);
      return bound == 0 ? 0 : draw() % bound;
    endfunction

    // Draw 1 with probability p
    function bit chance(real p);
      return real'(draw()) < p * 4294967296.0;
    endfunction

    // Restart the controller's previous results, as after a session change
    function void restart();
      value = '0;
      previous_result = '0;
    endfunction

    // Open round r with its mask; injections below apply to it
    function void start_round(round_t round, session_t session, slot_vec_t mask);
      this.round = round;
      this.session = session;
      this.mask = mask;
      foreach (ops[c]) ops[c] = '{default: 0};
      data_flips.delete();
      measurement_flips = '0;
      erased = '0;
      lost = 0;
    endfunction

    // List an operation of context ctx in this round; opens draws the seam's values
    function void list_op(int unsigned ctx, op_id_t id, int unsigned seam, bit opens);
      ops[ctx].listed = 1;
      ops[ctx].id = id;
      ops[ctx].seam = seam;
      ops[ctx].opens = opens;
      if (opens && seam != 0)
        for (int s = 0; s < NumSlots; s++)
        if (tile.slot_seam[s] == seam) value[s] = draw_below(2) != 0;
    endfunction

    // Flip data error mechanism m in this layer
    function void data_error(int unsigned m);
      data_flips.push_back(m);
      log_error(tile.patch_of_mechanism(m));
    endfunction

    // Count an injected error
    function void log_error(int patch);
      injected_t entry;
      entry.patch = patch;
      entry.round = round;
      error_log.push_back(entry);
      injected++;
    endfunction

    // Errors injected on a patch in rounds first to last, in serial order
    function int unsigned weight(int patch, round_t first, round_t last);
      int unsigned count;
      count = 0;
      foreach (error_log[i])
      if (error_log[i].patch == patch && round_at_or_after(
              error_log[i].round, first
          ) && round_at_or_after(
              last, error_log[i].round
          ))
        count++;
      return count;
    endfunction

    // Flip the result of slot s in this round only
    function void measurement_error(int unsigned s);
      measurement_flips[s] = !measurement_flips[s];
      log_error(tile.patch_of_slot(s));
    endfunction

    // Erase the 16-slot word w of this round
    function void erase_word(int unsigned w);
      erased[w] = 1'b1;
    endfunction

    // Lose this round
    function void lose_round();
      lost = 1;
    endfunction

    // A mechanism exists while its stabilizers can be measured: a seam's own
    // data qubits only while the seam is in the mask
    function bit mechanism_active(int unsigned m);
      mechanism_t mech;
      mech = tile.mechanisms[m];
      if (mech.patch >= 0) return 1;
      return mask[mech.slot_a];
    endfunction

    // Flip every active mechanism and every masked result with probability p
    function void noise(real p);
      foreach (tile.mechanisms[m]) if (mechanism_active(m) && chance(p)) data_error(m);
      for (int s = 0; s < NumSlots; s++)
      if (mask[s] && tile.used[s] && chance(p)) measurement_error(s);
    endfunction

    // Draw one error of the patch, its seams' own qubits and slots included:
    // a data error or a measurement error
    function void random_error(int patch);
      int unsigned candidates[$];
      int unsigned pick;
      slot_vec_t   slots;
      foreach (tile.mechanisms[m])
      if (tile.patch_of_mechanism(m) == patch && mechanism_active(m)) candidates.push_back(m);
      slots = '0;
      for (int s = 0; s < NumSlots; s++) slots[s] = mask[s] && tile.patch_of_slot(s) == patch;
      pick = draw_below(2);
      if (pick == 0 || slots == '0) begin
        data_error(candidates[draw_below(candidates.size())]);
        return;
      end
      forever begin
        int unsigned s;
        s = draw_below(NumSlots);
        if (slots[s]) begin
          measurement_error(s);
          return;
        end
      end
    endfunction

    // Close the round and give its frames as the controller forms them
    function void finish_round(output mask_frame_t mask_out, output event_frame_t frame);
      slot_vec_t previous_value, result;

      // Data errors of this layer, from the values after any seam draw
      previous_value = value;
      foreach (data_flips[i]) begin
        mechanism_t m;
        m = tile.mechanisms[data_flips[i]];
        value[m.slot_a] = !value[m.slot_a];
        if (m.spatial) value[m.slot_b] = !value[m.slot_b];
        if (m.label.present) obs_truth[m.label.obs] ^= 1'b1;
      end

      // Results as the controller reads them: erased words and lost rounds read 0
      result = '0;
      for (int s = 0; s < NumSlots; s++) begin
        if (!mask[s] || lost || erased[s/ErasureWordBits]) continue;
        result[s] = value[s] ^ measurement_flips[s];
      end

      // Truth of every listed operation: what the errors did to its seam parity
      for (int c = 0; c < NumCtx; c++) begin
        op_truth_t truth;
        if (!ops[c].listed) continue;
        truth.id = ops[c].id;
        truth.round = round;
        truth.session = session;
        truth.flip = 0;
        if (ops[c].seam != 0)
          for (int s = 0; s < NumSlots; s++)
          if (mask[s] && tile.slot_seam[s] == ops[c].seam)
            truth.flip ^= result[s] ^ previous_value[s];
        op_truth.push_back(truth);
      end

      // Erase every word of a lost round
      if (lost) erased = '1;

      // Frames
      mask_out = make_mask_frame(round, mask);
      frame = '{default: 0};
      frame.round = round;
      frame.session = session;
      frame.lost = lost;
      frame.erasure_flag = erased != '0;
      frame.erased = erased;
      for (int c = 0; c < NumCtx; c++) begin
        frame.parity[c] = ops[c].listed;
        frame.op[c] = ops[c].id;
      end
      frame.events = lost ? '0 : result ^ previous_result;
      previous_result = result;
    endfunction

  endclass

endpackage
