// =============================================================================
// dsc_rat_cover.sv : cover point of the line-boundary bypass
// =============================================================================

module dsc_rat_cover
  import dsc_pkg::*;
(
    input logic                                                 clk,
    input logic                                                 rst_n,
    input logic                                                 r1_go,
    input logic                                                 trace,
    input logic [BundleWidth-1:0][NumSrcs-1:0][BundleWidth-1:0] src_bypass
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // On the trace path a bypass only ever crosses from the first line
  c_line_bypass :
  cover property (r1_go && trace && |src_bypass);

endmodule

bind dsc_rat dsc_rat_cover u_rat_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .r1_go     (r1_go),
    .trace     (bundle.trace),
    .src_bypass(src_bypass)
);
