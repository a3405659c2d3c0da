// Shared constants at file scope, for modules whose ANSI ports use them.
`ifndef PK_CONSTS_VH
`define PK_CONSTS_VH
`include "pk_defs.vh"
`include "pk_regmap.vh"
`endif
