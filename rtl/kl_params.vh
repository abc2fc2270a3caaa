// Derived localparams, included inside a module body after LANES, EDGES, MSG_W and GF_M_MAX

// Message alphabet
localparam integer MSG_N = 1 << MSG_W;
localparam integer CH_N = 1 << `KL_CH_W;
localparam integer LABEL_N = 1 << GF_M_MAX;

// Label rows of CN_MUL and CN_INV, row label - 1
localparam integer LABEL_ROWS = LABEL_N - 1;

// Phase image tables, each padded to whole 256-bit words
localparam integer TBL_MUL_WORDS = (LABEL_ROWS * MSG_N * MSG_W + `KL_TBL_DW - 1) / `KL_TBL_DW;
localparam integer TBL_CONV_WORDS = (MSG_N * MSG_N * MSG_W + `KL_TBL_DW - 1) / `KL_TBL_DW;
localparam integer TBL_INV_WORDS = TBL_MUL_WORDS;
localparam integer TBL_CH2MSG_WORDS = (CH_N * MSG_W + `KL_TBL_DW - 1) / `KL_TBL_DW;
localparam integer TBL_VNA_WORDS = (CH_N * MSG_N * MSG_W + `KL_TBL_DW - 1) / `KL_TBL_DW;
localparam integer TBL_VNB_WORDS = TBL_CONV_WORDS;
localparam integer TBL_DEC_WORDS = (MSG_N * MSG_N * GF_M_MAX + `KL_TBL_DW - 1) / `KL_TBL_DW;

localparam integer TBL_MUL_BASE = 0;
localparam integer TBL_CONV_BASE = TBL_MUL_BASE + TBL_MUL_WORDS;
localparam integer TBL_INV_BASE = TBL_CONV_BASE + TBL_CONV_WORDS;
localparam integer TBL_CH2MSG_BASE = TBL_INV_BASE + TBL_INV_WORDS;
localparam integer TBL_VNA_BASE = TBL_CH2MSG_BASE + TBL_CH2MSG_WORDS;
localparam integer TBL_VNB_BASE = TBL_VNA_BASE + TBL_VNA_WORDS;
localparam integer TBL_DEC_BASE = TBL_VNB_BASE + TBL_VNB_WORDS;
localparam integer PH_WORDS = TBL_DEC_BASE + TBL_DEC_WORDS;

// Check-node set first, variable-node set from VN_A on
localparam integer TBL_CN_WORDS = TBL_VNA_BASE;

// Phase slot in the table store: the next power of two of words, or the
// image itself in a wide-field build, where a power of two would waste 44%
localparam integer PH_SLOT_WORDS = (GF_M_MAX > 4) ? PH_WORDS : (PH_WORDS <= 64) ? 64 :
    (PH_WORDS <= 128) ? 128 : (PH_WORDS <= 256) ? 256 : 512;

// Frontend image tables: T1, then T2 to T(GF_M_MAX - 1) of FE_TK_WORDS each
localparam integer FE_CHAIN = GF_M_MAX - 1;
localparam integer FE_T1_WORDS = 6;
localparam integer FE_TK_WORDS = 24;
localparam integer FE_COMB_WORDS = 96;
localparam integer FE_T1_BASE = 0;
localparam integer FE_T2_BASE = FE_T1_BASE + FE_T1_WORDS;
localparam integer FE_COMB_BASE = FE_T2_BASE + (GF_M_MAX - 2) * FE_TK_WORDS;
localparam integer FE_WORDS = FE_COMB_BASE + FE_COMB_WORDS;

// Profile image, in 16-byte beats
localparam integer PROF_BEATS = `KL_PROF_HDR_BEATS + 2 * (`KL_PHASES * PH_WORDS + FE_WORDS);

// Memory banking, symbol v in bank v mod LANES at word v / LANES
localparam integer LANE_W = $clog2(LANES);
localparam integer EDGE_DEPTH = EDGES / LANES;
localparam integer SYM_DEPTH = `KL_N_MAX / LANES;
