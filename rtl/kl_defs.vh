// Fixed widths, limits and codes of the block
`ifndef KL_DEFS_VH
`define KL_DEFS_VH

// Code limits
`define KL_CH_W 6
`define KL_SAMPLE_W 4
`define KL_Z_MAX 128
`define KL_Z_W 8
`define KL_N_MAX 2048
`define KL_SYM_IDX_W 12
`define KL_MB_MAX 8
`define KL_NB_MAX 16
`define KL_ROW_W 3
`define KL_COL_W 4
`define KL_MB_W 4
`define KL_NB_W 5
`define KL_SHIFT_W 7
`define KL_GF_M_W 3
`define KL_CIRC_MAX 48
`define KL_CIRC_W 6
`define KL_DEG_W 4
`define KL_VDEG_W 2
`define KL_DEG_MAX 12
`define KL_CRC_TYPE_W 2

// Profiles, phases, jobs
`define KL_SLOTS 4
`define KL_SLOT_W 2
`define KL_PHASES 4
`define KL_PHASE_W 2
`define KL_GEN_W 4
`define KL_RINGS 4
`define KL_RING_W 2
`define KL_JOBS_MAX 4
`define KL_TAG_W 2
`define KL_ITER_W 6
`define KL_ITER_MAX 32
`define KL_LEN_W 16
`define KL_E_MAX 8192
`define KL_STATUS_W 8
`define KL_OPCODE_W 8
`define KL_WEIGHT_W 16
`define KL_CRC_W 24

// Buses
`define KL_ADDR_W 32
`define KL_AXI_DW 128
`define KL_AXI_SW 16
`define KL_AXI_IDW 4
`define KL_AXIL_AW 12
`define KL_AXIL_DW 32
`define KL_TBL_DW 256

// Opcodes
`define KL_OP_DECODE 1
`define KL_OP_ENCODE 2
`define KL_OP_LOAD_PROFILE 3

// Status codes
`define KL_ST_OK 0
`define KL_ST_NOT_CONVERGED 1
`define KL_ST_CRC_FAIL 2
`define KL_ST_DESC_INVALID 3
`define KL_ST_PROFILE_INVALID 4
`define KL_ST_PROFILE_REFUSED 5
`define KL_ST_DMA_READ_ERR 6
`define KL_ST_DMA_WRITE_ERR 7
`define KL_ST_DESC_FETCH_ERR 8
`define KL_ST_ABORTED 9

// DMA clients, one AXI ID each
`define KL_RD_CLIENTS 5
`define KL_RD_DESC 0
`define KL_RD_PROFILE 1
`define KL_RD_SAMPLE 2
`define KL_RD_HARQ 3
`define KL_RD_ENC 4
`define KL_WR_CLIENTS 4
`define KL_WR_CPL 0
`define KL_WR_HARQ 1
`define KL_WR_ENC 2
`define KL_WR_RESULT 3
`define KL_BURST_MAX 16

// Table load ports
`define KL_PH_IDX_W 10
`define KL_FE_IDX_W 8

// Schedules, profile header byte 258
`define KL_SCHED_FLOODING 8'd0
`define KL_SCHED_LAYERED 8'd1

// Profile image
`define KL_PROF_MAGIC 8'h4B
`define KL_PROF_VERSION 8'd3
// images made before the schedule byte, read as flooding
`define KL_PROF_VERSION_FLOODING 8'd2
`define KL_PROF_HDR_BEATS 18

// Profile list entries read through kl_profile_tbl's list ports. The label
// field is GF_M_MAX bits, so these expand only where that parameter is in scope.
//   row-order entry: {column degree 3, availability of b and a, other
//   circulants b and a of the column, degree, last, first, label, shift, col, row}
`define KL_RE_ROW_LSB 0
`define KL_RE_COL_LSB (`KL_RE_ROW_LSB + `KL_ROW_W)
`define KL_RE_SHIFT_LSB (`KL_RE_COL_LSB + `KL_COL_W)
`define KL_RE_LABEL_LSB (`KL_RE_SHIFT_LSB + `KL_SHIFT_W)
`define KL_RE_FIRST_BIT (`KL_RE_LABEL_LSB + GF_M_MAX)
`define KL_RE_LAST_BIT (`KL_RE_FIRST_BIT + 1)
`define KL_RE_DEG_LSB (`KL_RE_LAST_BIT + 1)
`define KL_RE_OTHER_A_LSB (`KL_RE_DEG_LSB + `KL_DEG_W)
`define KL_RE_OTHER_B_LSB (`KL_RE_OTHER_A_LSB + `KL_CIRC_W)
`define KL_RE_AVAIL_A_BIT (`KL_RE_OTHER_B_LSB + `KL_CIRC_W)
`define KL_RE_AVAIL_B_BIT (`KL_RE_AVAIL_A_BIT + 1)
`define KL_RE_VDEG3_BIT (`KL_RE_AVAIL_B_BIT + 1)
`define KL_ROW_ENTRY_W (`KL_RE_VDEG3_BIT + 1)
//   column-order entry: {degree, last, first, circulant index, label, shift, col, row}
`define KL_CE_ROW_LSB 0
`define KL_CE_COL_LSB (`KL_CE_ROW_LSB + `KL_ROW_W)
`define KL_CE_SHIFT_LSB (`KL_CE_COL_LSB + `KL_COL_W)
`define KL_CE_LABEL_LSB (`KL_CE_SHIFT_LSB + `KL_SHIFT_W)
`define KL_CE_CIRC_LSB (`KL_CE_LABEL_LSB + GF_M_MAX)
`define KL_CE_FIRST_BIT (`KL_CE_CIRC_LSB + `KL_CIRC_W)
`define KL_CE_LAST_BIT (`KL_CE_FIRST_BIT + 1)
`define KL_CE_DEG_LSB (`KL_CE_LAST_BIT + 1)
`define KL_COL_ENTRY_W (`KL_CE_DEG_LSB + `KL_VDEG_W)

`endif
