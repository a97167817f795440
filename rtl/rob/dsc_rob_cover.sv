// =============================================================================
// dsc_rob_cover.sv : cover points of traps in a commit group
// =============================================================================

module dsc_rob_cover
  import dsc_pkg::*;
(
    input logic                   clk,
    input logic                   rst_n,
    input logic                   trap_valid,
    input logic [CommitWidth-1:0] trap_lane
);

  logic [2:0] position;

  always_comb begin
    position = '0;
    for (int lane = 0; lane < CommitWidth; lane++) begin
      if (trap_lane[lane]) position = 3'(lane);
    end
  end

  covergroup cg_trap @(posedge clk);
    cp_trap_position: coverpoint position iff (rst_n && trap_valid) {
      bins lane[] = {[0 : CommitWidth - 1]};
    }
  endgroup

  cg_trap trap_cover = new();

endmodule

bind dsc_rob dsc_rob_cover u_rob_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .trap_valid(trap_valid),
    .trap_lane (u_commit.trap_lane_q)
);
