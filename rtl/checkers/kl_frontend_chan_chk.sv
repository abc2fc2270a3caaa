// Assertions for kl_frontend_chan
module kl_frontend_chan_chk #(
    parameter int T1_WORDS = 6
) (
    input logic       clk,
    input logic       rst_n,
    input logic       load_t1,
    input logic [2:0] t1_word
);

  `include "kl_chk_start.svh"

  // A table load opens the table's clock gate, so it must name a word of
  // that table, or the gate toggles with nothing written.
  a_t1_word_in_table :
  assert property (@(posedge clk) disable iff (!checked_rst_n)
      load_t1 |-> int'(t1_word) < T1_WORDS)
  else $error("kl_frontend_chan: T1 load of word %0d, past its %0d words", t1_word, T1_WORDS);

endmodule

bind kl_frontend_chan kl_frontend_chan_chk #(
    .T1_WORDS(FE_T1_WORDS)
) u_kl_frontend_chan_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .load_t1(load_t1),
    .t1_word(load_index[2:0])
);
