// =============================================================================
// dsc_replay_throttle.sv : replay count per window and thread demotion
// =============================================================================

module dsc_replay_throttle
  import dsc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NumThreads-1:0][1:0] replays,
    input logic [          15:0]      threshold,
    input logic [          15:0]      window,

    output logic [NumThreads-1:0] demote
);

  // ===========================================================================
  // Window
  // ===========================================================================

  logic [15:0] cycle_q;
  logic        window_end;

  assign window_end = (window <= 16'd1) || (cycle_q >= window - 16'd1);

  always_ff @(posedge clk) begin
    if (!rst_n || window_end) begin
      cycle_q <= '0;
    end else begin
      cycle_q <= cycle_q + 16'd1;
    end
  end

  // ===========================================================================
  // Counts and demotion
  // ===========================================================================

  logic [NumThreads-1:0][15:0] count_q;
  logic [NumThreads-1:0][15:0] count_d;
  logic [NumThreads-1:0]       demote_q;

  // Counts saturate rather than wrap, so a long window never undercounts
  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      logic [16:0] sum;
      sum = 17'(count_q[thread]) + 17'(replays[thread]);
      count_d[thread] = sum[16] ? 16'hffff : sum[15:0];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q  <= '0;
      demote_q <= '0;
    end else if (window_end) begin
      count_q <= '0;
      for (int thread = 0; thread < NumThreads; thread++) begin
        demote_q[thread] <= count_d[thread] > threshold;
      end
    end else begin
      count_q <= count_d;
    end
  end

  assign demote = demote_q;

endmodule
