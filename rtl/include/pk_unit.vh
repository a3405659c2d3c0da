// Shared constants at compilation-unit scope, where ANSI port lists can use them.
// A guard keeps one copy per compilation, whatever the file order.
`ifndef PK_UNIT_VH
`define PK_UNIT_VH
`include "pk_defs.vh"
`include "pk_regmap.vh"
`endif
