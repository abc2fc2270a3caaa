// Lookup table with its storage cut away, for control proofs. The read data
// is left undriven, so the proof treats it as a free input on every cycle.
module kl_flop_table #(
    parameter ENTRY_W = 5,
    parameter ENTRIES = 1024,
    parameter READ_PORTS = 2,
    parameter LOAD_W = 256
) (
    input clk,
    input test_en,
    input load_en,
    input load_bank,
    input [((ENTRY_W * ENTRIES + LOAD_W - 1) / LOAD_W > 1 ? $clog2(
(ENTRY_W * ENTRIES + LOAD_W - 1) / LOAD_W
) : 1) - 1 : 0] load_word,
    input [LOAD_W - 1 : 0] load_data,
    input read_bank,
    input [READ_PORTS * $clog2(ENTRIES) - 1 : 0] rd_addr,
    output [READ_PORTS * ENTRY_W - 1 : 0] rd_data
);
endmodule
