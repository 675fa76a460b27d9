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

  class lsc_dec_errors;

    lsc_dec_graph_builder graph;

    // Truth
    op_truth_t            op_truth  [$];
    obs_vec_t             obs_truth;
    int unsigned          injected;

    function new(lsc_dec_graph_builder graph, int unsigned seed);
      this.graph = graph;
    endfunction

    // Restart the controller's previous results, as after a session change
    function void restart();
    endfunction

    // Open round r with its mask; injections below apply to it
    function void start_round(round_t round, session_t session, slot_vec_t mask);
    endfunction

    // List an operation of context ctx in this round; opens draws the seam's values
    function void list_op(int unsigned ctx, op_id_t id, int unsigned seam, bit opens);
    endfunction

    // Flip data error mechanism m in this layer
    function void data_error(int unsigned m);
    endfunction

    // Flip the result of slot s in this round only
    function void measurement_error(int unsigned s);
    endfunction

    // Erase word w of this round
    function void erase_word(int unsigned w);
    endfunction

    // Lose this round
    function void lose_round();
    endfunction

    // Flip every mechanism and every masked result with probability p
    function void noise(real p);
    endfunction

    // Close the round and give its frames as the controller forms them
    function void finish_round(output mask_frame_t mask, output event_frame_t frame);
    endfunction

  endclass

endpackage
