// =============================================================================
// dsc_rob_exc.sv : oldest reported exception of each thread
// =============================================================================

module dsc_rob_exc
  import dsc_pkg::*;
#(
    parameter int SlotWidth = 6
) (
    input logic clk,
    input logic rst_n,

    // Completions with an exception, with the list slot of the uop's row.
    // Lanes that this cycle's partial flush squashes may be among them.
    input logic    [NumCompLanes-1:0]                  lane_valid,
    input thread_t [NumCompLanes-1:0]                  lane_thread,
    input logic    [NumCompLanes-1:0][  SlotWidth-1:0] lane_slot,
    input logic    [NumCompLanes-1:0][RobColWidth-1:0] lane_col,
    input cause_t  [NumCompLanes-1:0]                  lane_cause,
    input logic    [NumCompLanes-1:0][  XlenWidth-1:0] lane_tval,

    input logic [NumThreads-1:0][SlotWidth-1:0] list_head,
    input logic [NumThreads-1:0]                flush,

    // Partial flush after the entry at cut_slot, cut_col
    input logic [NumThreads-1:0]                  cut,
    input logic [NumThreads-1:0][  SlotWidth-1:0] cut_slot,
    input logic [NumThreads-1:0][RobColWidth-1:0] cut_col,

    // Cause and value of the oldest exception recorded so far
    output cause_t [NumThreads-1:0]                cause,
    output logic   [NumThreads-1:0][XlenWidth-1:0] tval
);

  localparam int KeyWidth = SlotWidth + RobColWidth;
  localparam int Cands = NumCompLanes + 1;
  localparam int Levels = $clog2(Cands);
  localparam int Leaves = 2 ** Levels;

  typedef struct packed {
    logic [SlotWidth-1:0]   slot;
    logic [RobColWidth-1:0] col;
    cause_t                 cause;
    logic [XlenWidth-1:0]   tval;
  } record_t;

  logic    [NumThreads-1:0] record_valid_q;
  record_t [NumThreads-1:0] record_q;
  logic    [NumThreads-1:0] record_valid_d;
  record_t [NumThreads-1:0] record_d;

  // ===========================================================================
  // Selection
  // ===========================================================================

  // Program order of two entries of a thread is the order of their rows in
  // the thread's list, so the key is the row's distance from the list head.
  for (genvar t = 0; t < NumThreads; t++) begin : g_thread
    logic    [    Levels:0][Leaves-1:0]               cand_valid;
    logic    [    Levels:0][Leaves-1:0][KeyWidth-1:0] cand_key;
    record_t [    Levels:0][Leaves-1:0]               cand;
    logic    [KeyWidth-1:0]                           cut_key;

    always_comb begin
      cand_valid       = '0;
      cand_key         = '0;
      cand             = '0;

      // Leaves: the record, then every completion lane of this thread
      cand_valid[0][0] = record_valid_q[t];
      cand_key[0][0]   = {record_q[t].slot - list_head[t], record_q[t].col};
      cand[0][0]       = record_q[t];
      for (int l = 0; l < NumCompLanes; l++) begin
        cand_valid[0][l+1] = lane_valid[l] && (lane_thread[l] == thread_t'(t));
        cand_key[0][l+1] = {lane_slot[l] - list_head[t], lane_col[l]};
        cand[0][l+1] = '{
            slot: lane_slot[l],
            col: lane_col[l],
            cause: lane_cause[l],
            tval: lane_tval[l]
        };
      end

      // Pairwise reduction, the smaller key is older
      for (int level = 0; level < Levels; level++) begin
        for (int n = 0; n < (Leaves >> (level + 1)); n++) begin
          if (cand_valid[level][2*n] && (!cand_valid[level][2*n+1]
              || cand_key[level][2*n] <= cand_key[level][2*n+1])) begin
            cand_valid[level+1][n] = 1'b1;
            cand_key[level+1][n]   = cand_key[level][2*n];
            cand[level+1][n]       = cand[level][2*n];
          end else begin
            cand_valid[level+1][n] = cand_valid[level][2*n+1];
            cand_key[level+1][n]   = cand_key[level][2*n+1];
            cand[level+1][n]       = cand[level][2*n+1];
          end
        end
      end

      record_d[t] = cand[Levels][0];

      // The oldest candidate lies after the branch only when every one does,
      // so a record is kept when any candidate is at or before the branch.
      // This is judged at the leaves, beside the reduction, to keep the cut
      // off the end of it.
      cut_key = {cut_slot[t] - list_head[t], cut_col[t]};
      record_valid_d[t] = 1'b0;
      for (int n = 0; n < Cands; n++) begin
        if (cand_valid[0][n] && !(cut[t] && cand_key[0][n] > cut_key)) begin
          record_valid_d[t] = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Records
  // ===========================================================================

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      record_valid_q <= '0;
    end else begin
      record_valid_q <= record_valid_d & ~flush;
    end
  end

  always_ff @(posedge clk) begin
    record_q <= record_d;
  end

  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      cause[t] = record_q[t].cause;
      tval[t]  = record_q[t].tval;
    end
  end

endmodule
