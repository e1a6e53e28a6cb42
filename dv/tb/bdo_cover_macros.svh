`define BDO_COVER(name, expr) \
  name : cover property (@(posedge clk) disable iff (!rst_n) (expr));

`define BDO_COVER_EDGES(name, expr) \
  c_``name``_declared : cover property (@(posedge clk) disable iff (!rst_n) $rose(expr)); \
  c_``name``_cleared : cover property (@(posedge clk) disable iff (!rst_n) $fell(expr));
