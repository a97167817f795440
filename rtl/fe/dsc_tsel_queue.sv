// =============================================================================
// dsc_tsel_queue.sv : uop queue and bundle window of one thread
// =============================================================================

module dsc_tsel_queue
  import dsc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Queue cleared by a mispredict or a full flush of the thread. A partial
    // flush finds it already empty and keeps the line arriving with it.
    input logic clear,

    // Trace line from F2, already filtered for this thread
    input logic      line_valid,
    input tline_t    line,
    input fetch_id_t line_fetch_id,
    input ctx_t      line_ctx,

    // Decode group taken for this thread
    input logic                        group_valid,
    input logic      [DecodeWidth-1:0] group_lanes,
    input ctx_t                        group_ctx,
    input uop_t      [DecodeWidth-1:0] group_uop,
    input fetch_id_t [DecodeWidth-1:0] group_fetch_id,
    input logic      [DecodeWidth-1:0] group_block_start,
    input logic      [DecodeWidth-1:0] group_block_end,

    // Lanes whose prefix fits the room, closing the rest of a trace candidate
    input logic [BundleWidth-1:0] lane_room,

    // Candidate bundle, taken when the thread is selected
    input  logic                           take,
    output logic                           cand_valid,
    output logic                           cand_trace,
    output ctx_t                           cand_ctx,
    output logic         [            2:0] cand_count,
    output bundle_lane_t [BundleWidth-1:0] cand_lane,
    output bundle_need_t                   cand_need,
    output bundle_need_t [BundleWidth-1:0] cand_lane_need,
    output logic                           cand_any,

    output logic [1:0] lines_free
);

  // ===========================================================================
  // Types
  // ===========================================================================

  localparam int Entries = QueueLines;
  localparam int EntryWidth = $clog2(Entries);
  localparam int LineBits = $bits(tline_t);

  typedef logic [EntryWidth-1:0] entry_idx_t;
  typedef logic [4:0] uop_count_t;

  typedef struct packed {
    uop_t [DecodeWidth-1:0]      uop;
    fetch_id_t [DecodeWidth-1:0] fetch_id;
    logic [DecodeWidth-1:0]      block_start;
    logic [DecodeWidth-1:0]      block_end;
  } group_t;

  localparam int GroupBits = $bits(group_t);

  // A decode group is kept in the low bits of a line-sized entry
  typedef struct packed {
    logic                trace;
    uop_count_t          count;
    logic                parity;
    fetch_id_t           fetch_id;
    ctx_t                ctx;
    logic [LineBits-1:0] payload;
  } entry_t;

  function automatic entry_idx_t next_idx(entry_idx_t idx);
    return (int'(idx) == Entries - 1) ? '0 : idx + 1'b1;
  endfunction

  function automatic entry_idx_t add_idx(entry_idx_t idx, logic [EntryWidth:0] step);
    logic [EntryWidth+1:0] sum;
    sum = {1'b0, idx} + {1'b0, step};
    return (int'(sum) >= Entries) ? entry_idx_t'(int'(sum) - Entries) : entry_idx_t'(sum);
  endfunction

  // ===========================================================================
  // Lane formation
  // ===========================================================================

  typedef logic [PcWidth-7:0] pc_block_t;
  typedef pc_block_t [TraceSegments-1:0] segment_next_t;

  // Segment bases one 64-byte block on, shared by every lane of the line
  function automatic segment_next_t segment_next(pc_t [TraceSegments-1:0] seg_base);
    segment_next_t next;
    for (int g = 0; g < TraceSegments; g++) begin
      next[g] = seg_base[g][PcWidth-1:6] + 1'b1;
    end
    return next;
  endfunction

  // The slot's first-use count is read by the live-in limit, not here
  // verilator lint_off UNUSEDSIGNAL
  function automatic bundle_lane_t trace_lane(tline_t tl, segment_next_t next, slot_idx_t s,
                                              logic parity, fetch_id_t fetch_id);
    bundle_lane_t       lane;
    tslot_t             slot;
    pc_t                base;
    logic         [6:0] low;
    slot                = tl.slot[s];
    base                = tl.head.seg_base[slot.segment];
    low                 = {1'b0, base[5:0]} + {1'b0, slot.offset};

    lane                = '0;
    lane.valid          = 1'b1;
    lane.uop.pc         = {low[6] ? next[slot.segment] : base[PcWidth-1:6], low[5:0]};
    lane.uop.rvc        = slot.rvc;
    lane.uop.fu         = slot.fu;
    lane.uop.op         = slot.op;
    lane.uop.dst        = slot.dst;
    lane.uop.imm        = slot.imm;
    lane.uop.pred_taken = slot.pred_taken;

    // Sources by architectural register, a local one by its producer's destination
    for (int i = 0; i < NumSrcs; i++) begin
      case (slot.src[i].kind)
        SrcLiveIn, SrcLiveFirst: lane.uop.src[i] = {1'b1, areg_t'(slot.src[i].value)};
        SrcLocal:                lane.uop.src[i] = {1'b1, tl.slot[slot.src[i].value[3:0]].dst.areg};
        default:                 lane.uop.src[i] = '0;
      endcase
    end

    lane.fetch_id    = fetch_id;
    lane.tsrc        = slot.src;
    lane.slot        = s;
    lane.line        = parity;
    lane.trace_start = (s == '0);
    lane.trace_end   = ({1'b0, s} == tl.head.count - 5'd1);
    lane.last_writer = slot.last_writer;
    lane.block_start = lane.trace_start;
    lane.block_end   = lane.trace_end;

    // Conditional branches are exits 0 to 2, an ending indirect jump is exit 3
    for (int k = 0; k < TraceMaxBranches; k++) begin
      if ((k < int'(tl.head.branches)) && (tl.head.exit_slot[k] == s)) begin
        lane.exit_valid = 1'b1;
        lane.exit       = 2'(k);
      end
    end
    if (lane.trace_end && tl.head.ends_indirect) begin
      lane.exit_valid = 1'b1;
      lane.exit       = 2'd3;
    end
    return lane;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic bundle_lane_t decode_lane(group_t group, int k);
    bundle_lane_t lane;
    lane             = '0;
    lane.valid       = 1'b1;
    lane.uop         = group.uop[k];
    lane.fetch_id    = group.fetch_id[k];
    lane.slot        = slot_idx_t'(k);
    lane.block_start = group.block_start[k];
    lane.block_end   = group.block_end[k];
    return lane;
  endfunction

  function automatic bundle_need_t lane_need(fu_e fu, areg_ref_t dst);
    bundle_need_t need;
    need          = '0;
    need.uops     = 3'd1;
    need.int_dsts = {2'b0, is_renamed(dst) && !dst.areg.fp};
    need.fp_dsts  = {2'b0, is_renamed(dst) && dst.areg.fp};
    case (fu)
      FuMul, FuDiv:                      need.muldiv = 3'd1;
      FuBr, FuJal, FuJalr, FuCsr, FuSys: need.control = 3'd1;
      FuLoad:                            need.memory = 3'd1;
      FuStore:                           need.memory = 3'd1;
      FuAmo:                             need.memory = 3'd1;
      FuFpu, FuFdiv:                     need.fpu = 3'd1;
      default:                           need.alu = 3'd1;
    endcase
    need.loads  = {2'b0, fu inside {FuLoad, FuAmo}};
    need.stores = {2'b0, fu inside {FuStore, FuAmo}};
    return need;
  endfunction

  function automatic bundle_need_t need_add(bundle_need_t a, bundle_need_t b);
    bundle_need_t sum;
    sum.uops     = a.uops + b.uops;
    sum.int_dsts = a.int_dsts + b.int_dsts;
    sum.fp_dsts  = a.fp_dsts + b.fp_dsts;
    sum.muldiv   = a.muldiv + b.muldiv;
    sum.control  = a.control + b.control;
    sum.alu      = a.alu + b.alu;
    sum.memory   = a.memory + b.memory;
    sum.fpu      = a.fpu + b.fpu;
    sum.loads    = a.loads + b.loads;
    sum.stores   = a.stores + b.stores;
    return sum;
  endfunction

  // ===========================================================================
  // Storage
  // ===========================================================================

  entry_t                    entry     [Entries];
  entry_idx_t                head;
  logic       [EntryWidth:0] count;
  logic       [         4:0] used_head;
  logic                      parity;

  entry_t                    incoming;
  entry_idx_t                tail;
  logic                      line_arrive;
  logic                      line_in;

  assign tail              = add_idx(head, count);
  // The candidate and the write data take an arriving line without the
  // clear, which comes late from the resolution's age compare. A clear empties
  // the queue and keeps the thread from being picked in any case.
  assign line_arrive       = line_valid && (int'(count) < Entries);
  assign line_in           = line_arrive && !clear;
  assign lines_free        = 2'(Entries - int'(count));

  assign incoming.trace    = 1'b1;
  assign incoming.count    = line.head.count;
  assign incoming.parity   = parity;
  assign incoming.fetch_id = line_fetch_id;
  assign incoming.ctx      = line_ctx;
  assign incoming.payload  = line;

  // ===========================================================================
  // Window: head entry and the one behind it, or the line arriving from F2
  // ===========================================================================

  entry_t       first;

  // The second entry's context is that of the bundle's first line
  // verilator lint_off UNUSEDSIGNAL
  entry_t       second;
  // verilator lint_on UNUSEDSIGNAL
  logic         first_valid;
  logic         second_valid;
  logic   [4:0] first_used;

  always_comb begin
    first        = incoming;
    first_valid  = line_arrive;
    first_used   = '0;
    second       = incoming;
    second_valid = 1'b0;
    if (count != '0) begin
      first       = entry[head];
      first_valid = 1'b1;
      first_used  = used_head;
      if (int'(count) >= 2) begin
        second       = entry[next_idx(head)];
        second_valid = 1'b1;
      end else begin
        second_valid = line_arrive;
      end
    end
  end

  tline_t       first_line;
  tline_t       second_line;
  group_t       first_group;
  logic   [4:0] first_left;
  logic   [4:0] window_left;
  logic         second_usable;

  assign first_line = tline_t'(first.payload);
  // A bundle reaches at most its first BundleWidth slots into the second line
  always_comb begin
    tline_t whole;
    whole            = tline_t'(second.payload);
    second_line      = '0;
    second_line.head = whole.head;
    for (int k = 0; k < BundleWidth; k++) begin
      second_line.slot[k] = whole.slot[k];
    end
  end
  segment_next_t first_next;
  segment_next_t second_next;

  assign first_next    = segment_next(first_line.head.seg_base);
  assign second_next   = segment_next(second_line.head.seg_base);
  assign first_group   = group_t'(first.payload[GroupBits-1:0]);
  assign first_left    = first.count - first_used;

  // The lanes pick their line by the queued head alone. A line that bypasses
  // an empty queue fills every lane, and its late uop count only closes the
  // lanes past its end, so the count does not reach the wide lane muxes.
  assign window_left   = (count == '0) ? 5'(TraceSlots) : entry[head].count - used_head;
  assign second_usable = second_valid && second.trace && first.trace;

  // ===========================================================================
  // Candidate bundle
  // ===========================================================================

  bundle_lane_t [BundleWidth-1:0]      lane;
  logic         [BundleWidth-1:0]      lane_open;
  logic         [BundleWidth-1:0]      lane_in;
  logic         [BundleWidth-1:0][1:0] lane_first_uses;

  always_comb begin
    for (int k = 0; k < BundleWidth; k++) begin
      slot_idx_t position;
      logic [4:0] behind;
      position = slot_idx_t'(first_used + 5'(k));
      behind   = 5'(k) - window_left;
      if (!first.trace) begin
        lane[k]            = decode_lane(first_group, k % DecodeWidth);
        lane_open[k]       = (k < DecodeWidth) && (5'(k) < first.count);
        lane_first_uses[k] = '0;
      end else if (5'(k) < window_left) begin
        lane[k]            = trace_lane(first_line, first_next, position, first.parity,
                                        first.fetch_id);
        lane_open[k]       = 5'(k) < first_left;
        lane_first_uses[k] = first_line.slot[position].first_uses;
      end else begin
        lane[k]            = trace_lane(second_line, second_next, behind[3:0], second.parity,
                                        second.fetch_id);
        lane_open[k]       = second_usable && (behind < second.count);
        lane_first_uses[k] = second_line.slot[behind[3:0]].first_uses;
      end
    end
  end

  // Trace lanes stop before the first-use live-ins would pass the limit or
  // the room would be overdrawn. A decode group is never cut.
  always_comb begin
    logic [4:0] live_ins;
    logic       stop;
    live_ins = '0;
    stop     = !first_valid;
    for (int k = 0; k < BundleWidth; k++) begin
      live_ins = live_ins + {3'b0, lane_first_uses[k]};
      if (!lane_open[k] || (live_ins > 5'(BundleMaxLiveIns))
          || (first.trace && !lane_room[k])) begin
        stop = 1'b1;
      end
      lane_in[k] = !stop;
    end
  end

  // The lane needs feed the room check that closes lanes, so they are formed
  // apart from the lanes taken
  always_comb begin
    for (int k = 0; k < BundleWidth; k++) begin
      cand_lane_need[k] = lane_need(lane[k].uop.fu, lane[k].uop.dst);
    end
  end

  always_comb begin
    bundle_need_t sum;
    cand_count = '0;
    cand_need  = '0;
    sum        = '0;
    for (int k = 0; k < BundleWidth; k++) begin
      cand_lane[k]       = lane[k];
      cand_lane[k].valid = lane_in[k];
      sum                = need_add(sum, cand_lane_need[k]);
      if (lane_in[k]) begin
        cand_count = cand_count + 3'd1;
        cand_need  = sum;
      end
    end
  end

  assign cand_valid = first_valid && lane_in[0];
  assign cand_any   = first_valid;
  assign cand_trace = first.trace;
  assign cand_ctx   = first.ctx;

  // ===========================================================================
  // Queue update
  // ===========================================================================

  logic [4:0] taken_first;
  logic [4:0] taken_second;
  logic       pop_first;
  logic       pop_second;
  logic [1:0] pops;

  // Worked out as if the candidate were taken, so that the select arrives
  // only at the last mux of the queue state
  always_comb begin
    taken_first  = '0;
    taken_second = '0;
    pop_first    = 1'b0;
    pop_second   = 1'b0;
    if (!first.trace || ({2'b0, cand_count} >= first_left)) begin
      taken_first = first_left;
      pop_first   = 1'b1;
    end else begin
      taken_first = {2'b0, cand_count};
    end
    if (first.trace && ({2'b0, cand_count} > first_left)) begin
      taken_second = {2'b0, cand_count} - first_left;
      pop_second   = (taken_second == second.count);
    end
    pops = {1'b0, pop_first} + {1'b0, pop_second};
  end

  logic   write_en;
  logic   group_in;
  entry_t write_entry;
  group_t group_pack;

  assign group_in               = group_valid && !clear && (int'(count) < Entries);

  assign group_pack.uop         = group_uop;
  assign group_pack.fetch_id    = group_fetch_id;
  assign group_pack.block_start = group_block_start;
  assign group_pack.block_end   = group_block_end;

  always_comb begin
    write_entry = incoming;
    if (!line_arrive) begin
      write_entry.trace    = 1'b0;
      write_entry.count    = 5'($countones(group_lanes));
      write_entry.parity   = 1'b0;
      write_entry.fetch_id = group_fetch_id[0];
      write_entry.ctx      = group_ctx;
      write_entry.payload  = LineBits'(group_pack);
    end
  end

  // A line used up by the bypass in its arrival cycle is still written, beyond
  // the queue's count, so that the write does not wait for the select
  assign write_en = group_in || line_in;

  for (genvar e = 0; e < Entries; e++) begin : g_entry
    entry_t data;
    logic   entry_clk;
    logic   entry_write;

    assign entry_write = write_en && (tail == entry_idx_t'(e));

    dsc_clock_gate u_entry_gate (
        .clk        (clk),
        .enable     (entry_write),
        .test_enable(1'b0),
        .gated_clk  (entry_clk)
    );

    always_ff @(posedge entry_clk) begin
      if (entry_write) begin
        data <= write_entry;
      end
    end

    assign entry[e] = data;
  end

  logic       [EntryWidth:0] count_kept;
  logic       [EntryWidth:0] count_taken;
  entry_idx_t                head_taken;
  logic       [         4:0] used_taken;

  assign count_kept  = count + {{EntryWidth{1'b0}}, line_in || group_in};
  assign count_taken = count_kept - {{(EntryWidth - 1) {1'b0}}, pops};

  always_comb begin
    case (pops)
      2'd0: begin
        head_taken = head;
        used_taken = first_used + taken_first;
      end
      2'd1: begin
        head_taken = next_idx(head);
        used_taken = taken_second;
      end
      default: begin
        head_taken = next_idx(next_idx(head));
        used_taken = '0;
      end
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head      <= '0;
      count     <= '0;
      used_head <= '0;
      parity    <= 1'b0;
    end else begin
      if (line_in) begin
        parity <= !parity;
      end
      if (clear) begin
        count     <= '0;
        used_head <= '0;
      end else if (take) begin
        head      <= head_taken;
        count     <= count_taken;
        used_head <= used_taken;
      end else begin
        count     <= count_kept;
        used_head <= first_used;
      end
    end
  end

endmodule
