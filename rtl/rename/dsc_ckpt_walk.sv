// =============================================================================
// dsc_ckpt_walk.sv : walk port of the rename checkpoints
// =============================================================================

module dsc_ckpt_walk
  import dsc_pkg::*;
  import dsc_ckpt_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Recoveries of cycle 1 and their kills, per thread
    input logic    [NumThreads-1:0] walk_request,
    input logic    [NumThreads-1:0] repair_start,
    input logic    [NumThreads-1:0] full_flush,
    input logic    [NumThreads-1:0] recovery_kill,
    input logic    [NumThreads-1:0] start_kill,
    input rob_id_t [NumThreads-1:0] resolve_rob_id,

    dsc_walk_if.ckpt walk,

    // Map writes of the entries read, and the state of the port
    output map_write_t [     WalkWidth-1:0] walk_write,
    output logic       [    NumThreads-1:0] walk_wait,
    output logic                            walk_active,
    output thread_t                         walk_thread,
    output logic                            walk_end,
    output logic       [CkptsPerThread-1:0] walk_keep,
    output heads_t                          walk_head_next
);

  logic    [    NumThreads-1:0] walk_wait_q;
  logic    [    NumThreads-1:0] walk_waiting;
  rob_id_t [    NumThreads-1:0] walk_last_q;
  logic                         walk_active_q;
  thread_t                      walk_thread_q;
  thread_t                      walk_served_q;
  heads_t                       walk_head_q;
  logic    [CkptsPerThread-1:0] walk_keep_q;

  // ===========================================================================
  // Waiting threads
  // ===========================================================================

  for (genvar t = 0; t < NumThreads; t++) begin : g_thread
    logic walk_owner;

    assign walk_owner = walk_active_q && walk_thread_q == thread_t'(t);
    assign walk_waiting[t] = walk_request[t] || walk_wait_q[t];
    assign walk.pause[t] = walk_waiting[t] || walk_owner;

    // A newer recovery of the thread replaces a waiting or running walk
    always_ff @(posedge clk) begin
      if (!rst_n || full_flush[t]) begin
        walk_wait_q[t] <= 1'b0;
      end else if (walk.start && walk.thread == thread_t'(t)) begin
        walk_wait_q[t] <= 1'b0;
      end else if (walk_request[t]) begin
        walk_wait_q[t] <= 1'b1;
      end else if (repair_start[t]) begin
        walk_wait_q[t] <= 1'b0;
      end
    end

    always_ff @(posedge clk) begin
      if (walk_request[t]) begin
        walk_last_q[t] <= resolve_rob_id[t];
      end
    end
  end

  // ===========================================================================
  // Port
  // ===========================================================================

  // One walk runs at a time. A waiting thread takes the port in the cycle
  // after the running walk ends, the threads alternating when both wait.
  thread_t walk_pick;
  logic    walk_any;

  always_comb begin
    walk_any = (walk_waiting != '0) && !walk_active_q;
    if (walk_waiting[0] && walk_waiting[1]) begin
      walk_pick = !walk_served_q;
    end else begin
      walk_pick = walk_waiting[1];
    end
  end

  // A walk requested this cycle starts at once on a free port
  assign walk.start  = walk_any;
  assign walk.thread = walk_pick;
  assign walk.last   = walk_request[walk_pick] ? resolve_rob_id[walk_pick] : walk_last_q[walk_pick];

  // Entries read out by the reorder buffer, oldest first
  always_comb begin
    logic [2:0] int_step;
    logic [2:0] fp_step;
    int_step = '0;
    fp_step  = '0;
    for (int i = 0; i < WalkWidth; i++) begin
      walk_write[i] = walk.lane[i];
      walk_write[i].valid = walk.lane_valid[i] && walk.lane[i].valid;
      if (walk_write[i].valid) begin
        if (walk.lane[i].areg.fp) begin
          fp_step = fp_step + 3'd1;
        end else begin
          int_step = int_step + 3'd1;
        end
      end
    end
    walk_head_next.int_ptr = int_advance(walk_head_q.int_ptr[IntPtrWidth-1:0], 5'(int_step));
    walk_head_next.fp_ptr  = fp_advance(walk_head_q.fp_ptr[FpPtrWidth-1:0], 5'(fp_step));
  end

  assign walk_keep = walk_keep_q | walk.keep;
  assign walk_end  = walk_active_q && walk.done && !recovery_kill[walk_thread_q];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      walk_active_q <= 1'b0;
      walk_thread_q <= '0;
      walk_served_q <= '0;
    end else if (walk_any) begin
      walk_active_q <= !start_kill[walk_pick];
      walk_thread_q <= walk_pick;
      walk_served_q <= walk_pick;
    end else if (walk_active_q && (walk.done || recovery_kill[walk_thread_q])) begin
      walk_active_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (walk_any) begin
      walk_head_q <= walk.commit_head[walk_pick];
      walk_keep_q <= '0;
    end else if (walk_active_q) begin
      walk_head_q <= walk_head_next;
      walk_keep_q <= walk_keep;
    end
  end

  assign walk_wait   = walk_wait_q;
  assign walk_active = walk_active_q;
  assign walk_thread = walk_thread_q;

endmodule
