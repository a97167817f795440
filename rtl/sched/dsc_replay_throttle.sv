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

    output logic [NumThreads-1:0] demote,
    output logic [NumThreads-1:0] demote_next
);

  // ===========================================================================
  // Window
  // ===========================================================================

  // Register writes are taken at the start of a window; a length of zero disables demotion
  logic [15:0] cycle_q;
  logic [15:0] window_q;
  logic [15:0] threshold_q;
  logic        window_end;

  assign window_end = (window_q <= 16'd1) || (cycle_q >= window_q - 16'd1);

  always_ff @(posedge clk) begin
    if (!rst_n || window_end) begin
      cycle_q     <= '0;
      window_q    <= window;
      threshold_q <= threshold;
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

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      demote_next[thread] = rst_n && (window_end ? window_q != '0 && count_d[thread] > threshold_q
          : demote_q[thread]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q  <= '0;
      demote_q <= '0;
    end else begin
      count_q  <= window_end ? '0 : count_d;
      demote_q <= demote_next;
    end
  end

  assign demote = demote_q;

endmodule
