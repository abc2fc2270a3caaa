// Macro shape choice of the RAM wrappers, included inside the module body
// after SHAPE_SET (0 for the one-port fakeram7 shapes, 1 for the fakeregfile
// shapes), WIDTH and DEPTH. Everything here is a constant expression rather
// than a function, so line coverage has no elaboration-only code to count.

`ifndef KL_RAM_SHAPE_VH
`define KL_RAM_SHAPE_VH
`define KL_RAM_FIELD(table, shape) (table[(shape)*32+:32])
`define KL_RAM_TILED(shape) \
    (((WIDTH + `KL_RAM_FIELD(SHAPE_BITS, shape) - 1) / `KL_RAM_FIELD(SHAPE_BITS, shape)) * \
     ((DEPTH + `KL_RAM_FIELD(SHAPE_WORDS, shape) - 1) / `KL_RAM_FIELD(SHAPE_WORDS, shape)) * \
     `KL_RAM_FIELD(SHAPE_AREA, shape))
`endif

localparam FLOP_LIMIT = 4096;

// Shape tables, shape 0 in the low field: words, bits and area in units of
// 0.1 um2. The register file set has three shapes, and its unused fields
// repeat shape 0, which then never wins.
localparam [287:0] SHAPE_WORDS = (SHAPE_SET == 0) ?
    {32'd64, 32'd64, 32'd64, 32'd128, 32'd256, 32'd256, 32'd2048, 32'd64, 32'd256} :
    {32'd128, 32'd128, 32'd128, 32'd128, 32'd128, 32'd128, 32'd32, 32'd64, 32'd128};
localparam [287:0] SHAPE_BITS = (SHAPE_SET == 0) ?
    {32'd28, 32'd25, 32'd21, 32'd64, 32'd34, 32'd32, 32'd39, 32'd256, 32'd256} :
    {32'd64, 32'd64, 32'd64, 32'd64, 32'd64, 32'd64, 32'd46, 32'd64, 32'd64};
localparam [287:0] SHAPE_AREA = (SHAPE_SET == 0) ?
    {32'd752, 32'd672, 32'd564, 32'd3440, 32'd3655, 32'd3440, 32'd33539, 32'd15174, 32'd27519} :
    {32'd2752, 32'd2752, 32'd2752, 32'd2752, 32'd2752, 32'd2752, 32'd824, 32'd2293, 32'd2752};

// total macro area of each shape tiled over the array
localparam integer TILED_0 = `KL_RAM_TILED(0);
localparam integer TILED_1 = `KL_RAM_TILED(1);
localparam integer TILED_2 = `KL_RAM_TILED(2);
localparam integer TILED_3 = `KL_RAM_TILED(3);
localparam integer TILED_4 = `KL_RAM_TILED(4);
localparam integer TILED_5 = `KL_RAM_TILED(5);
localparam integer TILED_6 = `KL_RAM_TILED(6);
localparam integer TILED_7 = `KL_RAM_TILED(7);
localparam integer TILED_8 = `KL_RAM_TILED(8);

// smallest area, then the lowest shape that gives it
localparam integer LEAST_1 = (TILED_1 < TILED_0) ? TILED_1 : TILED_0;
localparam integer LEAST_2 = (TILED_2 < LEAST_1) ? TILED_2 : LEAST_1;
localparam integer LEAST_3 = (TILED_3 < LEAST_2) ? TILED_3 : LEAST_2;
localparam integer LEAST_4 = (TILED_4 < LEAST_3) ? TILED_4 : LEAST_3;
localparam integer LEAST_5 = (TILED_5 < LEAST_4) ? TILED_5 : LEAST_4;
localparam integer LEAST_6 = (TILED_6 < LEAST_5) ? TILED_6 : LEAST_5;
localparam integer LEAST_7 = (TILED_7 < LEAST_6) ? TILED_7 : LEAST_6;
localparam integer LEAST = (TILED_8 < LEAST_7) ? TILED_8 : LEAST_7;
localparam integer CHEAPEST = (TILED_0 == LEAST) ? 0 : (TILED_1 == LEAST) ? 1 :
    (TILED_2 == LEAST) ? 2 : (TILED_3 == LEAST) ? 3 : (TILED_4 == LEAST) ? 4 :
    (TILED_5 == LEAST) ? 5 : (TILED_6 == LEAST) ? 6 : (TILED_7 == LEAST) ? 7 : 8;

// cheapest shape, or -1 for flops
localparam SHAPE = (WIDTH * DEPTH > FLOP_LIMIT) ? CHEAPEST : -1;
localparam MACRO_WORDS = `KL_RAM_FIELD(SHAPE_WORDS, (SHAPE < 0) ? 0 : SHAPE);
localparam MACRO_BITS = `KL_RAM_FIELD(SHAPE_BITS, (SHAPE < 0) ? 0 : SHAPE);
