// =============================================================================
// dsc_disp_cover.sv : cover point of dispatch meeting a broadcast
// =============================================================================

module dsc_disp_cover
  import dsc_pkg::*;
(
    input logic                                      clk,
    input logic                                      rst_n,
    input logic      [ BundleWidth-1:0]              lane_fire,
    input ptag_ref_t [ BundleWidth-1:0][NumSrcs-1:0] read_tag,
    input logic      [NumWakeBuses-1:0]              wake_valid,
    input ptag_t     [NumWakeBuses-1:0]              wake_tag
);

  logic meets_broadcast;

  always_comb begin
    meets_broadcast = 1'b0;
    for (int lane = 0; lane < BundleWidth; lane++) begin
      for (int s = 0; s < NumSrcs; s++) begin
        for (int b = 0; b < NumWakeBuses; b++) begin
          if (lane_fire[lane] && read_tag[lane][s].valid && wake_valid[b]
              && wake_tag[b] == read_tag[lane][s].tag) begin
            meets_broadcast = 1'b1;
          end
        end
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); c_dispatch_meets_broadcast :
  cover property (meets_broadcast);

endmodule

bind dsc_disp dsc_disp_cover u_disp_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .lane_fire (lane_fire),
    .read_tag  (read_tag),
    .wake_valid(wake_if.valid),
    .wake_tag  (wake_if.tag)
);
