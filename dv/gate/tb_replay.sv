// Replay of a recorded top-level run on the synthesized kl_top
//
// test_gate_decode.py records every port of the RTL at every falling clock
// edge while the model checks the run. We drive the same inputs into the
// netlist at the same edges and compare every output bit that the RTL knew.
// The netlist starts from x like the RTL, so an output that stays unknown
// here where the RTL knew it fails too.
`timescale 1ns / 1ps

module tb_replay;

  localparam integer INPUT_BITS = 219;
  localparam integer OUTPUT_BITS = 306;
  localparam real HALF_PERIOD_NS = 1.3;
  localparam integer MIN_CYCLES = 1000;

  reg clk;
  reg [INPUT_BITS-1:0] stimulus;
  reg [INPUT_BITS-1:0] next_stimulus;
  reg [OUTPUT_BITS-1:0] expected;

  // inputs
  wire rst_n;
  wire test_en;
  wire [11:0] s_axil_awaddr;
  wire [2:0] s_axil_awprot;
  wire s_axil_awvalid;
  wire [31:0] s_axil_wdata;
  wire [3:0] s_axil_wstrb;
  wire s_axil_wvalid;
  wire s_axil_bready;
  wire [11:0] s_axil_araddr;
  wire [2:0] s_axil_arprot;
  wire s_axil_arvalid;
  wire s_axil_rready;
  wire m_axi_awready;
  wire m_axi_wready;
  wire [3:0] m_axi_bid;
  wire [1:0] m_axi_bresp;
  wire m_axi_bvalid;
  wire m_axi_arready;
  wire [3:0] m_axi_rid;
  wire [127:0] m_axi_rdata;
  wire [1:0] m_axi_rresp;
  wire m_axi_rlast;
  wire m_axi_rvalid;

  `include "kl_top_dut.svh"

  assign {
    rst_n,
    test_en,
    s_axil_awaddr,
    s_axil_awprot,
    s_axil_awvalid,
    s_axil_wdata,
    s_axil_wstrb,
    s_axil_wvalid,
    s_axil_bready,
    s_axil_araddr,
    s_axil_arprot,
    s_axil_arvalid,
    s_axil_rready,
    m_axi_awready,
    m_axi_wready,
    m_axi_bid,
    m_axi_bresp,
    m_axi_bvalid,
    m_axi_arready,
    m_axi_rid,
    m_axi_rdata,
    m_axi_rresp,
    m_axi_rlast,
    m_axi_rvalid
  } = stimulus;

  wire [OUTPUT_BITS-1:0] seen = {
    s_axil_awready,
    s_axil_wready,
    s_axil_bresp,
    s_axil_bvalid,
    s_axil_arready,
    s_axil_rdata,
    s_axil_rresp,
    s_axil_rvalid,
    m_axi_awid,
    m_axi_awaddr,
    m_axi_awlen,
    m_axi_awsize,
    m_axi_awburst,
    m_axi_awlock,
    m_axi_awcache,
    m_axi_awprot,
    m_axi_awvalid,
    m_axi_wdata,
    m_axi_wstrb,
    m_axi_wlast,
    m_axi_wvalid,
    m_axi_bready,
    m_axi_arid,
    m_axi_araddr,
    m_axi_arlen,
    m_axi_arsize,
    m_axi_arburst,
    m_axi_arlock,
    m_axi_arcache,
    m_axi_arprot,
    m_axi_arvalid,
    m_axi_rready,
    irq
  };

  // The recorded clock starts high at time 0, as the cocotb clock does.
  initial begin
    clk = 1'b1;
    forever #(HALF_PERIOD_NS) clk = ~clk;
  end

  int errors = 0;
  int cycles = 0;
  int file;
  int header_inputs;
  int header_outputs;
  int header_cycles;
  string path;
  string line;

  initial begin
    stimulus = {INPUT_BITS{1'bx}};
    stimulus[INPUT_BITS-1] = 1'b0;
    stimulus[INPUT_BITS-2] = 1'b0;
    if (!$value$plusargs("trace=%s", path)) $fatal(1, "no +trace=FILE given");
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "cannot open %s", path);
    if ($fgets(line, file) == 0 ||
        $sscanf(line, "# %d %d %d", header_inputs, header_outputs, header_cycles) != 3)
      $fatal(1, "%s: no header line", path);
    if (header_inputs != INPUT_BITS || header_outputs != OUTPUT_BITS)
      $fatal(1, "%s: %0d input and %0d output bits, expected %0d and %0d", path, header_inputs,
             header_outputs, INPUT_BITS, OUTPUT_BITS);

    // one recorded line at every falling edge
    while ($fscanf(file, "%b %b\n", next_stimulus, expected) == 2) begin
      @(negedge clk);
      stimulus = next_stimulus;
      cycles++;
      #(HALF_PERIOD_NS / 4);
      // The first two lines are skipped. The RTL takes the rise from x at
      // time 0 as a rising edge and the cell models do not, so the RTL's
      // reset register samples rst_n one edge earlier and its logic, irq
      // included, leaves x one edge ahead of the netlist.
      if (cycles > 2 && (seen ==? expected) !== 1'b1) begin
        errors++;
        if (errors <= 10) report(cycles);
      end
    end
    $fclose(file);

    if (cycles != header_cycles) $error("%0d of %0d recorded clocks replayed", cycles, header_cycles);
    else if (cycles < MIN_CYCLES) $error("only %0d clocks recorded", cycles);
    else if (errors != 0) $error("%0d of %0d clocks differ from the RTL", errors, cycles);
    else begin
      $display("%0d clocks replayed, every known output equal", cycles);
      $display("TEST PASSED");
    end
    $finish;
  end

  task automatic report(input int cycle);
    string list;
    list = "";
    if ((seen[305:305] ==? expected[305:305]) !== 1'b1)
      list = {list, $sformatf(" s_axil_awready=%h (RTL %h)", seen[305:305], expected[305:305])};
    if ((seen[304:304] ==? expected[304:304]) !== 1'b1)
      list = {list, $sformatf(" s_axil_wready=%h (RTL %h)", seen[304:304], expected[304:304])};
    if ((seen[303:302] ==? expected[303:302]) !== 1'b1)
      list = {list, $sformatf(" s_axil_bresp=%h (RTL %h)", seen[303:302], expected[303:302])};
    if ((seen[301:301] ==? expected[301:301]) !== 1'b1)
      list = {list, $sformatf(" s_axil_bvalid=%h (RTL %h)", seen[301:301], expected[301:301])};
    if ((seen[300:300] ==? expected[300:300]) !== 1'b1)
      list = {list, $sformatf(" s_axil_arready=%h (RTL %h)", seen[300:300], expected[300:300])};
    if ((seen[299:268] ==? expected[299:268]) !== 1'b1)
      list = {list, $sformatf(" s_axil_rdata=%h (RTL %h)", seen[299:268], expected[299:268])};
    if ((seen[267:266] ==? expected[267:266]) !== 1'b1)
      list = {list, $sformatf(" s_axil_rresp=%h (RTL %h)", seen[267:266], expected[267:266])};
    if ((seen[265:265] ==? expected[265:265]) !== 1'b1)
      list = {list, $sformatf(" s_axil_rvalid=%h (RTL %h)", seen[265:265], expected[265:265])};
    if ((seen[264:261] ==? expected[264:261]) !== 1'b1)
      list = {list, $sformatf(" m_axi_awid=%h (RTL %h)", seen[264:261], expected[264:261])};
    if ((seen[260:229] ==? expected[260:229]) !== 1'b1)
      list = {list, $sformatf(" m_axi_awaddr=%h (RTL %h)", seen[260:229], expected[260:229])};
    if ((seen[228:221] ==? expected[228:221]) !== 1'b1)
      list = {list, $sformatf(" m_axi_awlen=%h (RTL %h)", seen[228:221], expected[228:221])};
    if ((seen[220:218] ==? expected[220:218]) !== 1'b1)
      list = {list, $sformatf(" m_axi_awsize=%h (RTL %h)", seen[220:218], expected[220:218])};
    if ((seen[217:216] ==? expected[217:216]) !== 1'b1)
      list = {list, $sformatf(" m_axi_awburst=%h (RTL %h)", seen[217:216], expected[217:216])};
    if ((seen[215:215] ==? expected[215:215]) !== 1'b1)
      list = {list, $sformatf(" m_axi_awlock=%h (RTL %h)", seen[215:215], expected[215:215])};
    if ((seen[214:211] ==? expected[214:211]) !== 1'b1)
      list = {list, $sformatf(" m_axi_awcache=%h (RTL %h)", seen[214:211], expected[214:211])};
    if ((seen[210:208] ==? expected[210:208]) !== 1'b1)
      list = {list, $sformatf(" m_axi_awprot=%h (RTL %h)", seen[210:208], expected[210:208])};
    if ((seen[207:207] ==? expected[207:207]) !== 1'b1)
      list = {list, $sformatf(" m_axi_awvalid=%h (RTL %h)", seen[207:207], expected[207:207])};
    if ((seen[206:79] ==? expected[206:79]) !== 1'b1)
      list = {list, $sformatf(" m_axi_wdata=%h (RTL %h)", seen[206:79], expected[206:79])};
    if ((seen[78:63] ==? expected[78:63]) !== 1'b1)
      list = {list, $sformatf(" m_axi_wstrb=%h (RTL %h)", seen[78:63], expected[78:63])};
    if ((seen[62:62] ==? expected[62:62]) !== 1'b1)
      list = {list, $sformatf(" m_axi_wlast=%h (RTL %h)", seen[62:62], expected[62:62])};
    if ((seen[61:61] ==? expected[61:61]) !== 1'b1)
      list = {list, $sformatf(" m_axi_wvalid=%h (RTL %h)", seen[61:61], expected[61:61])};
    if ((seen[60:60] ==? expected[60:60]) !== 1'b1)
      list = {list, $sformatf(" m_axi_bready=%h (RTL %h)", seen[60:60], expected[60:60])};
    if ((seen[59:56] ==? expected[59:56]) !== 1'b1)
      list = {list, $sformatf(" m_axi_arid=%h (RTL %h)", seen[59:56], expected[59:56])};
    if ((seen[55:24] ==? expected[55:24]) !== 1'b1)
      list = {list, $sformatf(" m_axi_araddr=%h (RTL %h)", seen[55:24], expected[55:24])};
    if ((seen[23:16] ==? expected[23:16]) !== 1'b1)
      list = {list, $sformatf(" m_axi_arlen=%h (RTL %h)", seen[23:16], expected[23:16])};
    if ((seen[15:13] ==? expected[15:13]) !== 1'b1)
      list = {list, $sformatf(" m_axi_arsize=%h (RTL %h)", seen[15:13], expected[15:13])};
    if ((seen[12:11] ==? expected[12:11]) !== 1'b1)
      list = {list, $sformatf(" m_axi_arburst=%h (RTL %h)", seen[12:11], expected[12:11])};
    if ((seen[10:10] ==? expected[10:10]) !== 1'b1)
      list = {list, $sformatf(" m_axi_arlock=%h (RTL %h)", seen[10:10], expected[10:10])};
    if ((seen[9:6] ==? expected[9:6]) !== 1'b1)
      list = {list, $sformatf(" m_axi_arcache=%h (RTL %h)", seen[9:6], expected[9:6])};
    if ((seen[5:3] ==? expected[5:3]) !== 1'b1)
      list = {list, $sformatf(" m_axi_arprot=%h (RTL %h)", seen[5:3], expected[5:3])};
    if ((seen[2:2] ==? expected[2:2]) !== 1'b1)
      list = {list, $sformatf(" m_axi_arvalid=%h (RTL %h)", seen[2:2], expected[2:2])};
    if ((seen[1:1] ==? expected[1:1]) !== 1'b1)
      list = {list, $sformatf(" m_axi_rready=%h (RTL %h)", seen[1:1], expected[1:1])};
    if ((seen[0:0] ==? expected[0:0]) !== 1'b1)
      list = {list, $sformatf(" irq=%h (RTL %h)", seen[0:0], expected[0:0])};
    $error("clock %0d:%s", cycle, list);
  endtask

endmodule
