// =============================================================================
// dsc_tfill_encode.sv : trace encoder and install, one uop a cycle
// =============================================================================

module dsc_tfill_encode
  import dsc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic invalidate,
    input logic trace_en,

    // Oldest retired entry of each thread
    input  logic [NumThreads-1:0] head_valid,
    input  logic [NumThreads-1:0] head_valid_next,
    input  uop_t [NumThreads-1:0] head_uop,
    input  logic [NumThreads-1:0] head_start,
    input  logic [NumThreads-1:0] head_end,
    input  ctx_t [NumThreads-1:0] head_ctx,
    input  logic [NumThreads-1:0] head_bad,
    output logic [NumThreads-1:0] pop,

    output logic             active,
           dsc_fill_if.tfill fill_if,

    // Install notice
    output logic                           fill_valid,
    output thread_t                        fill_thread,
    output pc_t                            fill_pc,
    output ctx_t                           fill_ctx,
    output logic    [                 1:0] fill_branches,
    output logic    [TraceMaxBranches-1:0] fill_dirs,
    output logic    [                 4:0] fill_count,
    output pc_t                            fill_next_pc
);

  // ===========================================================================
  // Helpers
  // ===========================================================================

  typedef logic [ArchIndexWidth-1:0] arch_idx_t;

  // Signed distance from a uop to the next one on its path
  typedef logic [20:0] step_t;

  // Exits at or after the given one are still open
  function automatic logic [TraceExits-1:0] open_exits(logic [1:0] closed);
    return 4'b1111 << closed;
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================

  logic                        busy;
  logic                        building;
  logic                        installing;
  thread_t                     current;
  thread_t                     last_thread;

  tline_t                      line;
  logic                        dropped;
  logic      [            4:0] slots;
  logic      [            1:0] branches;
  logic      [            2:0] segment;
  logic                        redirected;
  ctx_t                        block_ctx;
  thread_t                     block_thread;

  logic      [NumArchRegs-1:0] writer_valid;
  slot_idx_t                   writer_slot  [NumArchRegs];
  logic      [NumArchRegs-1:0] live_seen;

  pc_t                         next_pc;
  fu_e                         last_fu;

  // ===========================================================================
  // Entry selection
  // ===========================================================================

  thread_t                     chosen;
  logic                        step;
  uop_t                        entry_uop;
  logic                        entry_start;
  logic                        entry_end;
  ctx_t                        entry_ctx;
  logic                        entry_bad;

  // The thread is picked a cycle ahead from the next state of the heads and
  // of the encoder, because its select fans out into the whole slot encode
  function automatic thread_t pick(logic is_busy, thread_t held, thread_t last,
                                   logic [NumThreads-1:0] valid);
    if (is_busy) begin
      return held;
    end
    return (valid[0] && valid[1]) ? !last : valid[1];
  endfunction

  assign step        = enable && trace_en && !installing && head_valid[chosen] && !invalidate;
  assign entry_uop   = head_uop[chosen];
  assign entry_start = head_start[chosen];
  assign entry_end   = head_end[chosen];
  assign entry_ctx   = head_ctx[chosen];
  assign entry_bad   = head_bad[chosen];

  for (genvar t = 0; t < NumThreads; t++) begin : g_pop
    assign pop[t] = step && (chosen == thread_t'(t));
  end

  // ===========================================================================
  // Slot encode
  // ===========================================================================

  logic                        fresh;
  logic                        in_block;
  slot_idx_t                   index;
  logic      [            4:0] index_wide;
  logic      [            1:0] closed;
  logic      [            2:0] seg_now;
  logic                        seg_new;
  pc_t                         seg_base;
  logic      [            5:0] offset;
  tslot_t                      slot;
  logic                        violation;
  logic                        block_over;
  logic      [NumArchRegs-1:0] seen_next;

  assign fresh      = entry_start;
  assign in_block   = fresh || building;
  assign index_wide = fresh ? 5'd0 : slots;
  assign index      = index_wide[3:0];
  assign closed     = fresh ? 2'd0 : branches;
  assign seg_new    = fresh || redirected;
  assign seg_now    = fresh ? 3'd0 : (redirected ? segment + 3'd1 : segment);
  assign seg_base   = seg_new ? entry_uop.pc : line.head.seg_base[seg_now[1:0]];
  assign offset     = entry_uop.pc[5:0] - seg_base[5:0];

  // The segment reach is tested on the upper bits by compares rather than by
  // the full subtraction, which is too slow behind the entry select
  logic               reach;
  logic [PcWidth-7:0] base_high;
  logic [PcWidth-7:0] base_next;

  assign base_high = seg_base[PcWidth-1:6];
  assign base_next = base_high + 1'b1;
  assign reach     = seg_new
      || ((entry_uop.pc[PcWidth-1:6] == base_high) && (entry_uop.pc[5:0] >= seg_base[5:0]))
      || ((entry_uop.pc[PcWidth-1:6] == base_next) && (entry_uop.pc[5:0] < seg_base[5:0]));

  always_comb begin
    slot            = '0;
    slot.segment    = seg_now[1:0];
    slot.offset     = offset;
    slot.rvc        = entry_uop.rvc;
    slot.fu         = entry_uop.fu;
    slot.op         = entry_uop.op;
    slot.dst        = entry_uop.dst;
    slot.imm        = entry_uop.imm;
    slot.pred_taken = entry_uop.pred_taken;
    seen_next       = fresh ? '0 : live_seen;

    // Earlier slot, first use of a live-in, or a later use of one
    for (int i = 0; i < NumSrcs; i++) begin
      arch_idx_t reg_index;
      reg_index = map_index(entry_uop.src[i].areg);
      if (!is_renamed(entry_uop.src[i])) begin
        slot.src[i] = '{kind: SrcNone, value: '0};
      end else if (!fresh && writer_valid[reg_index]) begin
        slot.src[i] = '{kind: SrcLocal, value: {2'b0, writer_slot[reg_index]}};
      end else if (seen_next[reg_index]) begin
        slot.src[i] = '{kind: SrcLiveIn, value: entry_uop.src[i].areg};
      end else begin
        slot.src[i]          = '{kind: SrcLiveFirst, value: entry_uop.src[i].areg};
        seen_next[reg_index] = 1'b1;
        slot.first_uses      = slot.first_uses + 2'd1;
      end
    end

    if (is_renamed(entry_uop.dst)) begin
      slot.last_writer = open_exits(closed);
    end
  end

  // Where the trace rule ends a trace, the front end must have ended the block
  assign block_over = (index_wide == 5'd15) || (entry_uop.fu == FuJalr)
      || ((entry_uop.fu == FuBr) && (closed == 2'd2));

  assign violation = (index_wide > 5'd15) || (seg_now > 3'd3) || !reach || is_serializing(
      entry_uop.fu
  ) || entry_bad || (!fresh && (entry_ctx != block_ctx)) || (block_over && !entry_end);

  // The step to the next PC is chosen as the uop is taken. A branch or jal
  // immediate counts halfwords.
  logic  redirect;
  step_t step_next;

  assign redirect  = ((entry_uop.fu == FuBr) && entry_uop.pred_taken) || (entry_uop.fu == FuJal);
  assign step_next = redirect ? {entry_uop.imm.value, 1'b0} : (entry_uop.rvc ? 21'd2 : 21'd4);

  // The next PC is registered as the uop is taken. The low bits take the
  // step, and the upper bits are picked from the PC, its increment and its
  // decrement by the carry of the low add and the step's sign, which keeps a
  // carry chain over the whole PC off the line and the header macros.
  localparam int LowWidth = $bits(step_t);

  logic [        LowWidth:0] low_sum;
  logic [PcWidth-LowWidth-1:0] pc_high;
  logic [PcWidth-LowWidth-1:0] next_high;
  pc_t                         pc_next;

  assign low_sum = {1'b0, entry_uop.pc[LowWidth-1:0]} + {1'b0, step_next};
  assign pc_high = entry_uop.pc[PcWidth-1:LowWidth];

  always_comb begin
    next_high = pc_high;
    if (low_sum[LowWidth] && !step_next[LowWidth-1]) begin
      next_high = pc_high + 1'b1;
    end else if (!low_sum[LowWidth] && step_next[LowWidth-1]) begin
      next_high = pc_high - 1'b1;
    end
  end

  assign pc_next = {next_high, low_sum[LowWidth-1:0]};

  // ===========================================================================
  // Block state
  // ===========================================================================

  logic      finish;
  logic      encode_clk;
  arch_idx_t dst_index;

  assign dst_index = map_index(entry_uop.dst.areg);
  assign finish    = step && in_block && entry_end && !(dropped && !fresh) && !violation;

  dsc_clock_gate u_encode_gate (
      .clk        (clk),
      .enable     (step),
      .test_enable(1'b0),
      .gated_clk  (encode_clk)
  );

  // The gated clock ticks only in step cycles, so step is left out of the
  // writes below to keep its fan-out off the late trace enable
  always_ff @(posedge encode_clk) begin
    if (in_block) begin
      if (fresh) begin
        line                  <= '0;
        block_ctx             <= entry_ctx;
        block_thread          <= chosen;
        line.head.seg_base[0] <= entry_uop.pc;
      end else if (seg_new && (seg_now <= 3'd3)) begin
        line.head.seg_base[seg_now[1:0]] <= entry_uop.pc;
      end

      if (index_wide <= 5'd15) begin
        line.slot[index] <= slot;
      end

      // The previous writer of the destination stops being last for open exits
      if (is_renamed(entry_uop.dst) && !fresh && writer_valid[dst_index]) begin
        line.slot[writer_slot[dst_index]].last_writer <=
            line.slot[writer_slot[dst_index]].last_writer & ~open_exits(closed);
      end

      if ((entry_uop.fu == FuBr) && (closed <= 2'd2)) begin
        line.head.exit_slot[closed] <= index;
        line.head.dirs[closed]      <= entry_uop.pred_taken;
      end

      if (is_renamed(entry_uop.dst)) begin
        writer_slot[dst_index] <= index;
      end
      live_seen  <= seen_next;
      segment    <= seg_now;
      redirected <= redirect;
      slots      <= index_wide + 5'd1;
      branches   <= closed + 2'((entry_uop.fu == FuBr) && (closed <= 2'd2));
      next_pc    <= pc_next;
      last_fu    <= entry_uop.fu;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writer_valid <= '0;
    end else if (step && in_block) begin
      if (fresh) begin
        writer_valid <= '0;
      end
      if (is_renamed(entry_uop.dst)) begin
        writer_valid[dst_index] <= 1'b1;
      end
    end
  end

  // Next state, which also picks the next thread
  logic    busy_next;
  logic    building_next;
  logic    installing_next;
  logic    dropped_next;
  thread_t current_next;
  thread_t last_thread_next;

  always_comb begin
    busy_next        = busy;
    building_next    = building;
    installing_next  = installing;
    dropped_next     = dropped;
    current_next     = current;
    last_thread_next = last_thread;
    if (invalidate || !trace_en) begin
      // The trace cache drops a claimed way in the same cycle
      busy_next       = 1'b0;
      building_next   = 1'b0;
      installing_next = 1'b0;
      dropped_next    = 1'b0;
    end else if (step) begin
      current_next = chosen;
      if (!busy) begin
        last_thread_next = chosen;
      end
      if (in_block) begin
        dropped_next = (dropped && !fresh) || violation;
      end
      busy_next       = !entry_end;
      building_next   = in_block && !entry_end;
      installing_next = finish;
    end else if (installing && fill_if.ready) begin
      installing_next = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy        <= 1'b0;
      building    <= 1'b0;
      installing  <= 1'b0;
      dropped     <= 1'b0;
      current     <= '0;
      last_thread <= '0;
      chosen      <= '0;
    end else begin
      busy        <= busy_next;
      building    <= building_next;
      installing  <= installing_next;
      dropped     <= dropped_next;
      current     <= current_next;
      last_thread <= last_thread_next;
      chosen      <= pick(busy_next, current_next, last_thread_next, head_valid_next);
    end
  end

  // ===========================================================================
  // Install
  // ===========================================================================

  logic [TraceExits-1:0] exit_keep;

  // Exits beyond the trace's branches hold no last writers
  always_comb begin
    for (int k = 0; k < TraceExits; k++) begin
      exit_keep[k] = (k == TraceExits - 1) || (k < int'(branches));
    end
  end

  always_comb begin
    fill_if.line                    = line;
    fill_if.line.head.count         = slots;
    fill_if.line.head.branches      = branches;
    fill_if.line.head.ends_indirect = (last_fu == FuJalr);
    fill_if.line.head.next_pc       = next_pc;
    for (int s = 0; s < TraceSlots; s++) begin
      fill_if.line.slot[s].last_writer = line.slot[s].last_writer & exit_keep;
    end
  end

  assign active               = busy || installing;
  assign fill_if.valid        = rst_n && installing;
  assign fill_if.set          = line.head.seg_base[0][TcSetWidth:1];
  assign fill_if.tag.valid    = 1'b1;
  assign fill_if.tag.thread   = block_thread;
  assign fill_if.tag.pc_tag   = line.head.seg_base[0][PcWidth-1:TcSetWidth+1];
  assign fill_if.tag.ctx      = block_ctx;
  assign fill_if.tag.branches = branches;
  assign fill_if.tag.dirs     = line.head.dirs;
  assign fill_if.tag.count    = slots;

  // Notice one cycle after the write, never for a write lost to an invalidate
  // or for a trace found resident.
  // The flop is seen through rst_n, since it holds anything before the first
  // edge of a reset.
  logic fill_valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fill_valid_q <= 1'b0;
    end else begin
      fill_valid_q <= installing && fill_if.ready && !fill_if.resident && !invalidate && trace_en;
    end
  end

  assign fill_valid = rst_n && fill_valid_q;

  always_ff @(posedge clk) begin
    if (installing && fill_if.ready) begin
      fill_thread   <= block_thread;
      fill_pc       <= line.head.seg_base[0];
      fill_ctx      <= block_ctx;
      fill_branches <= branches;
      fill_dirs     <= line.head.dirs;
      fill_count    <= slots;
      fill_next_pc  <= next_pc;
    end
  end

endmodule
