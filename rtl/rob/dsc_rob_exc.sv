// =============================================================================
// dsc_rob_exc.sv : oldest reported exception of each thread
// =============================================================================

module dsc_rob_exc
  import dsc_pkg::*;
#(
    parameter int SlotWidth = RobRowWidth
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
    logic    [   Cands-1:0]               cand_valid;
    logic    [   Cands-1:0][KeyWidth-1:0] cand_key;
    record_t [   Cands-1:0]               cand;
    logic    [   Cands-1:0]               oldest;
    logic    [KeyWidth-1:0]               cut_key;

    always_comb begin
      // Candidates: the record, then every completion lane of this thread
      cand_valid[0] = record_valid_q[t];
      cand_key[0]   = {record_q[t].slot - list_head[t], record_q[t].col};
      cand[0]       = record_q[t];
      for (int l = 0; l < NumCompLanes; l++) begin
        cand_valid[l+1] = lane_valid[l] && (lane_thread[l] == thread_t'(t));
        cand_key[l+1] = {lane_slot[l] - list_head[t], lane_col[l]};
        cand[l+1] = '{
            slot: lane_slot[l],
            col: lane_col[l],
            cause: lane_cause[l],
            tval: lane_tval[l]
        };
      end

      // Every pair is compared at once, because a reduction tree of compares
      // and key selects does not fit behind the head's fan-out. The smaller
      // key is older, and of two equal keys the lower candidate wins.
      for (int i = 0; i < Cands; i++) begin
        oldest[i] = cand_valid[i];
        for (int j = 0; j < Cands; j++) begin
          if (j < i && cand_valid[j] && cand_key[j] <= cand_key[i]) begin
            oldest[i] = 1'b0;
          end
          if (j > i && cand_valid[j] && cand_key[j] < cand_key[i]) begin
            oldest[i] = 1'b0;
          end
        end
      end

      record_d[t] = '0;
      for (int i = 0; i < Cands; i++) begin
        record_d[t] = record_d[t] | (cand[i] & {$bits(record_t) {oldest[i]}});
      end

      // The oldest candidate lies after the branch only when every one does,
      // so a record is kept when any candidate is at or before the branch
      cut_key = {cut_slot[t] - list_head[t], cut_col[t]};
      record_valid_d[t] = 1'b0;
      for (int n = 0; n < Cands; n++) begin
        if (cand_valid[n] && !(cut[t] && cand_key[n] > cut_key)) begin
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
