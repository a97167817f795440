// =============================================================================
// dsc_rob_flush.sv : flush requests and the squash region
// =============================================================================

module dsc_rob_flush
  import dsc_pkg::*;
#(
    parameter int SlotWidth = 6
) (
    input logic clk,
    input logic rst_n,

    // Mispredicts and the full flush of a trap or serializing commit
    input logic    [NumThreads-1:0] res_valid,
    input rob_id_t [NumThreads-1:0] res_id,
    input age_t    [NumThreads-1:0] res_age,
    input logic    [NumThreads-1:0] res_mispredict,
    input pc_t     [NumThreads-1:0] res_target,
    input logic    [NumThreads-1:0] full_take,
    input logic                     full_redirect,
    input pc_t                      redirect_pc,

    // Row lists
    input logic [   RobRows-1:0]                row_alloc,
    input logic [   RobRows-1:0]                row_owner,
    input logic [   RobRows-1:0][SlotWidth-1:0] row_slot,
    input logic [NumThreads-1:0][SlotWidth-1:0] list_head,

    // Resolutions that this cycle's flush leaves standing
    output logic [NumThreads-1:0] res_take,

    // Flush acting this cycle
    output logic    [NumThreads-1:0] flush,
    output logic    [NumThreads-1:0] flush_all,
    output age_t    [NumThreads-1:0] flush_age,
    output pc_t     [NumThreads-1:0] flush_pc,
    output rob_id_t [NumThreads-1:0] cut_id,

    // Squash region of a partial flush
    output logic [NumThreads-1:0]                  partial,
    output logic [NumThreads-1:0][RobRowWidth-1:0] cut_row,
    output logic [NumThreads-1:0][RobColWidth-1:0] cut_col,
    output logic [NumThreads-1:0][  SlotWidth-1:0] cut_distance,
    output logic [   RobRows-1:0]                  flush_rows
);

  typedef logic [SlotWidth-1:0] slot_t;

  // ===========================================================================
  // Resolutions
  // ===========================================================================

  // The lanes come registered and already filtered against older flushes, so
  // only a full flush of this cycle can squash one. An accepted mispredict
  // truncates the thread after the branch, so its commit later flushes nothing.
  logic [NumThreads-1:0] full_q;
  logic [NumThreads-1:0] cut_take;

  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      res_take[t] = res_valid[t] && !full_q[t];
      cut_take[t] = res_take[t] && res_mispredict[t];
    end
  end

  // ===========================================================================
  // Full flush registers
  // ===========================================================================

  // A trap or a serializing commit flushes the whole thread in the cycle it
  // shows on the trap or commit port, and wins over a partial flush of the
  // thread due in that cycle
  logic [NumThreads-1:0] redirect_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      full_q     <= '0;
      redirect_q <= '0;
    end else begin
      full_q     <= full_take;
      redirect_q <= full_take & {NumThreads{full_redirect}};
    end
  end

  // ===========================================================================
  // Flush of this cycle
  // ===========================================================================

  // A serializing commit refetches from the next PC of the uop, as the commit
  // stage shows it, and a trap from zero
  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      flush[t]     = full_q[t] || cut_take[t];
      flush_all[t] = full_q[t];
      flush_age[t] = full_q[t] ? '0 : res_age[t] + age_t'(1);
      cut_id[t]    = res_id[t];
      if (full_q[t]) begin
        flush_pc[t] = redirect_q[t] ? redirect_pc : '0;
      end else begin
        flush_pc[t] = res_target[t];
      end
    end
  end

  // ===========================================================================
  // Squash region
  // ===========================================================================

  // A partial flush squashes the rows after the branch's row in the thread's
  // list and the columns after the branch in its own row
  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      partial[t]      = flush[t] && !flush_all[t];
      cut_row[t]      = cut_id[t][RobIdWidth-1:RobColWidth];
      cut_col[t]      = cut_id[t][RobColWidth-1:0];
      cut_distance[t] = row_slot[cut_row[t]] - list_head[t];
    end
    for (int r = 0; r < RobRows; r++) begin
      thread_t owner;
      owner = row_owner[r];
      flush_rows[r] = row_alloc[r] && flush[owner] && (flush_all[owner]
          || slot_t'(row_slot[r] - list_head[owner]) > cut_distance[owner]);
    end
  end

endmodule
