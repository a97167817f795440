// =============================================================================
// dsc_tsel_queue_cover.sv : cover point of the live-in limit
// =============================================================================

module dsc_tsel_queue_cover
  import dsc_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic                        first_valid,
    input logic [BundleWidth-1:0]      lane_open,
    input logic [BundleWidth-1:0][1:0] lane_first_uses
);

  logic limit_cut;

  // The candidate stops at the limit before any lane runs out of uops
  always_comb begin
    logic [4:0] live_ins;
    logic       open;
    live_ins  = '0;
    open      = first_valid;
    limit_cut = 1'b0;
    for (int k = 0; k < BundleWidth; k++) begin
      live_ins = live_ins + {3'b0, lane_first_uses[k]};
      if (open && lane_open[k] && live_ins > 5'(BundleMaxLiveIns)) limit_cut = 1'b1;
      open = open && lane_open[k] && live_ins <= 5'(BundleMaxLiveIns);
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); c_live_in_limit :
  cover property (limit_cut);

endmodule

bind dsc_tsel_queue dsc_tsel_queue_cover u_queue_cover (
    .clk            (clk),
    .rst_n          (rst_n),
    .first_valid    (first_valid),
    .lane_open      (lane_open),
    .lane_first_uses(lane_first_uses)
);
