// Bits of a count of m-bit symbols
`ifndef KL_SYM_BITS_VH
`define KL_SYM_BITS_VH

// A macro rather than a function, so that the sum is formed at the width of
// the expression it stands in, as every caller needs a different width. The
// GF(32) and GF(64) terms are dropped where GF_M_MAX leaves them out.
`define KL_SYM_BITS(m, count) \
    (((m) == 3'd2) ? ((count) << 1) : \
     ((m) == 3'd3) ? (((count) << 1) + (count)) : \
     (GF_M_MAX >= 5 && (m) == 3'd5) ? (((count) << 2) + (count)) : \
     (GF_M_MAX >= 6 && (m) == 3'd6) ? (((count) << 2) + ((count) << 1)) : \
     ((count) << 2))

`endif
