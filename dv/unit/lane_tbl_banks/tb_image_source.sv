// Phase images of every slot and phase, served one table set a request on the
// broadcast port
package tb_tables_pkg;
  typedef enum int {
    MUL,
    CONV,
    INV,
    CH2MSG,
    VNA,
    VNB,
    DEC
  } table_t;
endpackage

module tb_image_source
  import tb_tables_pkg::*;
#(
    parameter int MSG_W = 5,
    parameter int GF_M_MAX = 4,
    parameter int INDEX_W = 10
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               tl_req_valid,
    output logic               tl_req_ready,
    input  logic [        1:0] tl_req_slot,
    input  logic [        1:0] tl_req_phase,
    input  logic               tl_req_set,
    input  logic               tl_cancel,
    output logic               tl_word_valid,
    output logic [INDEX_W-1:0] tl_word_index,
    output logic [      255:0] tl_word_data,
    output logic               tl_done
);

  localparam int WORD_BITS = 256;
  localparam int MSG_N = 1 << MSG_W;
  localparam int LABEL_ROWS = (1 << GF_M_MAX) - 1;

  // table layout from the entry counts and widths of the phase image
  function automatic int words_of(int entries, int width);
    return (entries * width + WORD_BITS - 1) / WORD_BITS;
  endfunction

  localparam int MUL_WORDS = words_of(LABEL_ROWS * MSG_N, MSG_W);
  localparam int CONV_WORDS = words_of(MSG_N * MSG_N, MSG_W);
  localparam int INV_WORDS = words_of(LABEL_ROWS * MSG_N, MSG_W);
  localparam int CH2MSG_WORDS = words_of(64, MSG_W);
  localparam int VNA_WORDS = words_of(64 * MSG_N, MSG_W);
  localparam int VNB_WORDS = words_of(MSG_N * MSG_N, MSG_W);
  localparam int DEC_WORDS = words_of(MSG_N * MSG_N, GF_M_MAX);

  localparam int MUL_BASE = 0;
  localparam int CONV_BASE = MUL_BASE + MUL_WORDS;
  localparam int INV_BASE = CONV_BASE + CONV_WORDS;
  localparam int CH2MSG_BASE = INV_BASE + INV_WORDS;
  localparam int VNA_BASE = CH2MSG_BASE + CH2MSG_WORDS;
  localparam int VNB_BASE = VNA_BASE + VNA_WORDS;
  localparam int DEC_BASE = VNB_BASE + VNB_WORDS;
  localparam int IMAGE_WORDS = DEC_BASE + DEC_WORDS;
  localparam int CN_WORDS = VNA_BASE;

  logic [WORD_BITS-1:0] image[4][4][IMAGE_WORDS];
  int requests;
  int cancels;
  int words_sent;
  int set_requests[2];
  bit gaps = 1;
  bit done_with_last = 0;

  // The whole image on every request, as a store that ignores the set would
  // send it, so the lane tables must drop the other set's words.
  bit whole_image = 0;

  // image and check-node set sizes from the phase table image's table
  initial begin
    int expected;
    int expected_cn;
    case ({
      GF_M_MAX, MSG_W
    })
      {32'd4, 32'd4} : begin
        expected = 37;
        expected_cn = 13;
      end
      {32'd4, 32'd5} : begin
        expected = 118;
        expected_cn = 42;
      end
      {32'd4, 32'd6} : begin
        expected = 400;
        expected_cn = 144;
      end
      default: begin
        expected = 576;
        expected_cn = 288;
      end
    endcase
    if (IMAGE_WORDS != expected || CN_WORDS != expected_cn)
      $fatal(1, "image of %0d words with %0d in the check-node set, expected %0d and %0d",
             IMAGE_WORDS, CN_WORDS, expected, expected_cn);
  end

  function automatic void randomize_image(int slot, int phase);
    for (int word = 0; word < IMAGE_WORDS; word++) begin
      for (int part = 0; part < WORD_BITS / 32; part++)
      image[slot][phase][word][part*32+:32] = $urandom;
    end
  endfunction

  function automatic int base_of(table_t which);
    case (which)
      MUL: return MUL_BASE;
      CONV: return CONV_BASE;
      INV: return INV_BASE;
      CH2MSG: return CH2MSG_BASE;
      VNA: return VNA_BASE;
      VNB: return VNB_BASE;
      default: return DEC_BASE;
    endcase
  endfunction

  function automatic int entries_of(table_t which);
    case (which)
      MUL, INV: return LABEL_ROWS * MSG_N;
      CH2MSG: return 64;
      VNA: return 64 * MSG_N;
      default: return MSG_N * MSG_N;
    endcase
  endfunction

  function automatic int width_of(table_t which);
    return (which == DEC) ? GF_M_MAX : MSG_W;
  endfunction

  // entry i of a table: bits i w to i w + w - 1 of the table's bit string
  function automatic int entry(int slot, int phase, table_t which, int index);
    int width = width_of(which);
    int first = base_of(which) * WORD_BITS + index * width;
    int value = 0;
    for (int bit_index = 0; bit_index < width; bit_index++) begin
      int position = first + bit_index;
      value |= int'(image[slot][phase][position/WORD_BITS][position%WORD_BITS]) << bit_index;
    end
    return value;
  endfunction

  // broadcast
  initial begin
    tl_req_ready = 0;
    tl_word_valid = 0;
    tl_word_index = '0;
    tl_word_data = '0;
    tl_done = 0;
    requests = 0;
    cancels = 0;
    words_sent = 0;
    forever begin
      int slot;
      int phase;
      int word;
      int last;
      bit cancelled;
      @(posedge clk);
      if (!rst_n || !tl_req_valid) continue;
      repeat ($urandom_range(
          0, 3
      )) begin
        #2;
        if (tl_cancel) break;
        @(posedge clk);
      end
      #2;
      if (tl_cancel || !tl_req_valid) begin
        cancels += tl_cancel;
        continue;
      end
      slot = tl_req_slot;
      phase = tl_req_phase;
      word = (tl_req_set && !whole_image) ? CN_WORDS : 0;
      last = (tl_req_set || whole_image) ? IMAGE_WORDS : CN_WORDS;
      set_requests[tl_req_set]++;
      tl_req_ready = 1;
      @(posedge clk);
      #2;
      tl_req_ready = 0;
      requests++;
      cancelled = 0;
      while (word < last) begin
        if (tl_cancel || !rst_n) begin
          cancelled = 1;
          break;
        end
        if (!gaps || $urandom_range(0, 7) != 0) begin
          tl_word_valid = 1;
          tl_word_index = word[INDEX_W-1:0];
          tl_word_data  = image[slot][phase][word];
          word++;
          words_sent++;
          tl_done = done_with_last && word == last;
        end
        @(posedge clk);
        #2;
        tl_word_valid = 0;
      end
      if (tl_done) begin
        tl_done = 0;
      end else if (!cancelled && !tl_cancel && rst_n) begin
        tl_done = 1;
        @(posedge clk);
        #2;
        tl_done = 0;
      end else begin
        cancels++;
      end
    end
  end

endmodule
