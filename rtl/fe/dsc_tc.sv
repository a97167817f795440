// =============================================================================
// dsc_tc.sv : trace cache tags, line macros and lookup
// =============================================================================

module dsc_tc
  import dsc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Trace request (F1)
    input  logic                             treq_valid,
    input  thread_t                          treq_thread,
    input  pc_t                              treq_pc,
    input  logic      [TraceMaxBranches-1:0] treq_dirs,
    input  fetch_id_t                        treq_fetch_id,
    input  ctx_t                             treq_ctx,
    output logic      [      NumThreads-1:0] treq_ready,

    // Trace response (F2)
    output logic            tresp_valid,
    output thread_t         tresp_thread,
    output logic            tresp_hit,
    output logic      [1:0] tresp_branches,
    output logic      [4:0] tresp_count,
    output logic            tresp_indirect,
    output pc_t             tresp_next_pc,
    output fetch_id_t       tresp_fetch_id,

    dsc_line_if.tc        line_if,
    dsc_fill_if.tc        fill_if,
    dsc_flush_if.unit     flush_if,
    dsc_resolve_if.early  resolve_if,
    dsc_ctrl_if.unit      ctrl_if,
    dsc_event_if.tc       event_if
);

  // ===========================================================================
  // Types
  // ===========================================================================

  localparam int SlotVectorBits = TraceSlots * TcSlotBits;
  localparam int PlruBits = TcWays - 1;
  localparam int FillWaitLimit = 4;

  typedef logic [TcSetWidth-1:0] set_t;
  typedef logic [TcWayWidth-1:0] way_t;
  typedef logic [PlruBits-1:0] plru_t;

  // Tag fields that select a trace, without the valid bit
  typedef struct packed {
    thread_t                     thread;
    logic [TcPcTagWidth-1:0]     pc_tag;
    ctx_t                        ctx;
    logic [1:0]                  branches;
    logic [TraceMaxBranches-1:0] dirs;
  } tag_key_t;

  typedef struct packed {
    tag_key_t   key;
    logic [4:0] count;
  } tag_body_t;

  // Bit 0 points to the victim half, bits 1 and 2 to the victim way in each half
  function automatic way_t plru_victim(plru_t bits);
    return bits[0] ? {1'b1, bits[2]} : {1'b0, bits[1]};
  endfunction

  function automatic plru_t plru_touch(plru_t bits, way_t way);
    plru_t next;
    next = bits;
    if (!way[1]) begin
      next[0] = 1'b1;
      next[1] = !way[0];
    end else begin
      next[0] = 1'b0;
      next[2] = !way[0];
    end
    return next;
  endfunction

  function automatic logic [TraceMaxBranches-1:0] branch_mask(logic [1:0] branches);
    logic [TraceMaxBranches-1:0] mask;
    for (int b = 0; b < TraceMaxBranches; b++) begin
      mask[b] = (b < int'(branches));
    end
    return mask;
  endfunction

  // ===========================================================================
  // Request decode
  // ===========================================================================

  set_t                    req_set;
  logic [TcPcTagWidth-1:0] req_pc_tag;
  logic                    accept;
  logic                    fill_bubble;
  logic [             2:0] fill_wait;
  logic [  NumThreads-1:0] redirect;
  logic [  NumThreads-1:0] outstanding;
  logic [  NumThreads-1:0] f2_line_of;
  logic [  NumThreads-1:0] f2_miss_of;

  // Uops start on halfword boundaries, so PC bit 0 is not part of the index
  assign req_set    = treq_pc[TcSetWidth:1];
  assign req_pc_tag = treq_pc[PcWidth-1:TcSetWidth+1];

  // verilator lint_off UNUSEDSIGNAL
  logic unused_pc_bit;
  assign unused_pc_bit = treq_pc[0];
  // verilator lint_on UNUSEDSIGNAL

  // ===========================================================================
  // Request ready
  // ===========================================================================

  // A mispredicting thread takes the port in its resolution cycle; its queue and
  // outstanding block are being flushed, so room and the block are not checked.
  // Of two mispredicting threads, thread 0 takes the port and thread 1 waits.
  // The tag clock enable is left out because it rises with treq_valid, and a
  // ready must never depend on its own valid.
  logic [NumThreads-1:0] repair_due;
  logic [NumThreads-1:0] urgent;
  logic [NumThreads-1:0] request_open;

  for (genvar t = 0; t < NumThreads; t++) begin : g_ready
    logic normal;
    logic first;
    logic due_first;

    assign redirect[t] = resolve_if.early_valid[t] && resolve_if.early_res[t].mispredict;
    assign urgent[t] = redirect[t] || repair_due[t];
    assign normal = !outstanding[t] && !f2_miss_of[t]
        && (line_if.lines_free[t] > {1'b0, f2_line_of[t]});
    assign first = (t == 0) || !redirect[0];
    assign due_first = (redirect == '0) && ((t == 0) || !repair_due[0]);

    // A thread that resolved in the cycle before and whose request was not taken
    // keeps its priority through its own partial flush. Its queue and lookups
    // were dropped in its resolution cycle, so room and the block still hold.
    assign request_open[t] = ctrl_if.trace_en && !flush_if.invalidate
        && ((!flush_if.valid[t] && redirect[t] && first)
        || (!flush_if.all[t] && repair_due[t] && due_first && !fill_bubble)
        || (!flush_if.valid[t] && normal && !urgent[NumThreads-1-t] && !fill_bubble));
    assign treq_ready[t] = rst_n && request_open[t];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      repair_due <= '0;
    end else begin
      for (int t = 0; t < NumThreads; t++) begin
        repair_due[t] <= redirect[t] && !(accept && (treq_thread == thread_t'(t)));
      end
    end
  end

  // The lookup takes the ready without its reset gate. In reset every valid
  // that it sets is cleared first, and only RAM reads and payloads remain.
  assign accept = treq_valid && request_open[treq_thread];

  // ===========================================================================
  // Tags and F1 compare
  // ===========================================================================

  logic      [TcWays-1:0]      tag_valid    [TcSets];
  logic                        f2_valid;
  logic                        f2_valid_q;
  thread_t                     f2_thread;
  logic                        f2_hit;
  way_t                        f2_way;
  logic      [       1:0]      f2_branches;
  logic      [       4:0]      f2_count;
  fetch_id_t                   f2_fetch_id;
  ctx_t                        f2_ctx;
  logic                        f2_clk;
  set_t                        f2_set;
  logic                        claimed;
  logic                        claim_here;
  way_t                        claimed_way;
  set_t                        claimed_set;
  plru_t                       plru         [TcSets];

  logic      [TcWays-1:0]      way_match;
  logic      [TcWays-1:0][4:0] way_count;
  logic      [TcWays-1:0]      way_same;
  logic      [TcWays-1:0]      way_resident;
  logic      [TcWays-1:0]      way_write;
  logic      [TcWays-1:0]      way_claim;
  tag_body_t [TcWays-1:0]      way_body;

  set_t                        fill_set;
  set_t                        look_set;
  tag_body_t                   fill_body;

  assign fill_set               = fill_if.set;
  assign fill_body.key.thread   = fill_if.tag.thread;
  assign fill_body.key.pc_tag   = fill_if.tag.pc_tag;
  assign fill_body.key.ctx      = fill_if.tag.ctx;
  assign fill_body.key.branches = fill_if.tag.branches;
  assign fill_body.key.dirs     = fill_if.tag.dirs;
  assign fill_body.count        = fill_if.tag.count;

  for (genvar w = 0; w < TcWays; w++) begin : g_tag
    tag_body_t body    [TcSets];
    logic      tag_clk;

    // Tag fields change only when a fill claims this way
    dsc_clock_gate u_tag_gate (
        .clk        (clk),
        .enable     (way_claim[w]),
        .test_enable(1'b0),
        .gated_clk  (tag_clk)
    );

    always_ff @(posedge tag_clk) begin
      if (way_claim[w]) begin
        body[look_set] <= fill_body;
      end
    end

    assign way_body[w] = body[req_set];

    assign way_match[w] = tag_valid[req_set][w] && !(claim_here && (claimed_way == way_t'(w)))
        && (way_body[w].key.thread == treq_thread)
        && (way_body[w].key.pc_tag == req_pc_tag)
        && (way_body[w].key.ctx == treq_ctx)
        && (((way_body[w].key.dirs ^ treq_dirs) & branch_mask(
        way_body[w].key.branches
    )) == '0);
    assign way_count[w] = way_body[w].count;

    // A fill of a trace already held replaces it, or is dropped when its count
    // is the same too
    assign way_same[w] = tag_valid[fill_set][w] && (body[fill_set].key == fill_body.key);
    assign way_resident[w] = way_same[w] && (body[fill_set].count == fill_body.count);
  end

  // Longest hit, lowest way on a tie. Every pair of ways is ranked beside the
  // tag compare, so only an AND-OR level follows the match into the chip enables.
  logic              hit_any;
  way_t              hit_way;
  logic [TcWays-1:0] hit_onehot;

  for (genvar w = 0; w < TcWays; w++) begin : g_rank
    logic [TcWays-1:0] beats;

    for (genvar v = 0; v < TcWays; v++) begin : g_pair
      if (v < w) begin : g_after
        assign beats[v] = way_count[w] > way_count[v];
      end else if (v > w) begin : g_before
        assign beats[v] = way_count[w] >= way_count[v];
      end else begin : g_self
        assign beats[v] = 1'b1;
      end
    end

    assign hit_onehot[w] = way_match[w] && ((beats | ~way_match) == '1);
  end

  assign hit_any = way_match != '0;

  always_comb begin
    hit_way = '0;
    for (int w = 0; w < TcWays; w++) begin
      if (hit_onehot[w]) begin
        hit_way = way_t'(w);
      end
    end
  end

  // Hit fields by AND-OR on the one-hot hit, off the way encoder
  logic [1:0] hit_branches;
  logic [4:0] hit_count;

  always_comb begin
    hit_branches = '0;
    hit_count    = '0;
    for (int w = 0; w < TcWays; w++) begin
      hit_branches = hit_branches | (way_body[w].key.branches & {2{hit_onehot[w]}});
      hit_count    = hit_count | (way_count[w] & {5{hit_onehot[w]}});
    end
  end

  logic lookup_read;
  assign lookup_read = accept && hit_any;

  // ===========================================================================
  // Fill look, claim and write
  // ===========================================================================

  logic               look;
  logic               looked;
  logic               look_resident;
  logic  [TcWays-1:0] look_same;
  logic  [TcWays-1:0] look_valid;
  plru_t              look_plru;
  plru_t              claim_plru;
  way_t               victim;
  logic               claim;
  logic               resident_take;
  logic               fill_drop;
  logic               fill_write;
  logic               f2_touch;

  // Fill state, valid bits and pseudo-LRU state change only under the tag
  // clock enable
  logic               state_clk;

  dsc_clock_gate u_state_gate (
      .clk        (clk),
      .enable     (ctrl_if.tc_clock_en),
      .test_enable(1'b0),
      .gated_clk  (state_clk)
  );

  // A hit is recorded from F2, also in the cycles of a fill look
  assign f2_touch = f2_valid && f2_hit;

  // A fill first looks at its set: the way compares and the set's pseudo-LRU
  // state are registered, which keeps the set decode off the victim choice. The
  // set's tags cannot change until the claim, because one fill is handled at a
  // time and an invalidate drops the look.
  assign look = fill_if.valid && !looked && !claimed && ctrl_if.trace_en && ctrl_if.fill_clock_en
      && !flush_if.invalidate;

  always_ff @(posedge state_clk) begin
    if (look) begin
      look_set      <= fill_set;
      look_same     <= way_same;
      look_valid    <= tag_valid[fill_set];
      look_resident <= way_resident != '0;
    end
  end

  // Kept equal to the set's state through every hit in the set
  always_ff @(posedge state_clk) begin
    if (look) begin
      look_plru <= (f2_touch && (f2_set == fill_set)) ? plru_touch(plru[fill_set], f2_way) :
          plru[fill_set];
    end else if (looked) begin
      look_plru <= claim_plru;
    end
  end

  assign claim_plru = (f2_touch && (f2_set == look_set)) ? plru_touch(
      look_plru, f2_way
  ) : look_plru;

  always_comb begin
    logic found;
    found  = 1'b0;
    victim = plru_victim(claim_plru);
    for (int w = 0; w < TcWays; w++) begin
      if (!found && look_same[w]) begin
        found  = 1'b1;
        victim = way_t'(w);
      end
    end
    for (int w = 0; w < TcWays; w++) begin
      if (!found && !look_valid[w]) begin
        found  = 1'b1;
        victim = way_t'(w);
      end
    end
  end

  // The claim writes tag and valid bit at once, and the way stays hidden from
  // lookups until its line is written. The line is written in a cycle that takes
  // no lookup, since the macros have one port. Waiting for any lookup rather
  // than one of the same way keeps the tag compare off the macro address, and a
  // fill that has waited FillWaitLimit cycles closes the request port for one
  // cycle, so that it is written within a bounded time. A trace already resident
  // with the same count is taken without a claim or a write.
  assign claim = looked && !look_resident && ctrl_if.trace_en && ctrl_if.fill_clock_en
      && !flush_if.invalidate;
  assign resident_take = looked && look_resident && ctrl_if.trace_en && ctrl_if.fill_clock_en
      && !flush_if.invalidate;

  // A disabled trace path drops a claimed fill and frees its way, and the
  // fill unit drops the install in the same cycle, so it gives no notice
  assign fill_drop = claimed && !ctrl_if.trace_en;

  assign fill_if.ready = rst_n && ctrl_if.trace_en && ctrl_if.fill_clock_en
      && ((claimed && !accept) || (looked && look_resident));
  assign fill_if.resident = looked && look_resident;
  assign fill_write = fill_if.valid && claimed && fill_if.ready && !flush_if.invalidate;
  assign fill_bubble = claimed && ctrl_if.fill_clock_en && (fill_wait >= 3'(FillWaitLimit));

  for (genvar w = 0; w < TcWays; w++) begin : g_write
    assign way_claim[w] = claim && (victim == way_t'(w));
    assign way_write[w] = fill_write && (claimed_way == way_t'(w));
  end

  always_ff @(posedge state_clk) begin
    if (!rst_n || flush_if.invalidate || !ctrl_if.trace_en) begin
      looked <= 1'b0;
    end else if (look) begin
      looked <= 1'b1;
    end else if (claim || resident_take || !fill_if.valid) begin
      looked <= 1'b0;
    end
  end

  always_ff @(posedge state_clk) begin
    if (!rst_n || flush_if.invalidate || fill_drop) begin
      claimed   <= 1'b0;
      fill_wait <= '0;
    end else if (claim) begin
      claimed   <= 1'b1;
      fill_wait <= '0;
    end else if (fill_write) begin
      claimed <= 1'b0;
    end else if (claimed && (fill_wait != '1)) begin
      fill_wait <= fill_wait + 1'b1;
    end
  end

  always_ff @(posedge state_clk) begin
    if (claim) begin
      claimed_way <= victim;
      claimed_set <= look_set;
    end
  end

  assign claim_here = claimed && (claimed_set == req_set);

  // Invalidate wins over a fill write in the same cycle
  always_ff @(posedge state_clk) begin
    if (!rst_n || flush_if.invalidate) begin
      for (int s = 0; s < TcSets; s++) begin
        tag_valid[s] <= '0;
      end
    end else if (fill_drop) begin
      tag_valid[claimed_set][claimed_way] <= 1'b0;
    end else if (claim) begin
      tag_valid[look_set][victim] <= 1'b1;
    end
  end

  // Pseudo-LRU: a hit is recorded from F2, and a claim in the same set after it
  always_ff @(posedge state_clk) begin
    if (!rst_n) begin
      for (int s = 0; s < TcSets; s++) begin
        plru[s] <= '0;
      end
    end else begin
      if (f2_touch) begin
        plru[f2_set] <= plru_touch(plru[f2_set], f2_way);
      end
      if (claim) begin
        plru[look_set] <= plru_touch(claim_plru, victim);
      end
    end
  end

  // ===========================================================================
  // Line macros
  // ===========================================================================

  logic [SlotVectorBits-1:0]                     fill_slots;
  logic [   TcMacroBits-1:0]                     fill_header;
  logic [        TcWays-1:0][SlotVectorBits-1:0] read_slots;
  logic [        TcWays-1:0][   TcMacroBits-1:0] read_header;

  assign fill_slots  = fill_if.line.slot;
  assign fill_header = fill_if.line.head;

  // Chip enable of each way's six macros
  logic [TcWays-1:0] macro_enable;

  for (genvar w = 0; w < TcWays; w++) begin : g_way
    logic ram_ce;
    logic ram_we;
    set_t ram_addr;

    assign ram_ce = (accept && hit_onehot[w]) || way_write[w];
    assign macro_enable[w] = ram_ce;
    assign ram_we = way_write[w];
    assign ram_addr = way_write[w] ? claimed_set : req_set;

    for (genvar m = 0; m < TcSlotMacros; m++) begin : g_slot_ram
      dsc_ram #(
          .DEPTH(TcSets),
          .WIDTH(TcMacroBits)
      ) u_ram (
          .clk  (clk),
          .ce   (ram_ce),
          .we   (ram_we),
          .addr (ram_addr),
          .wdata(fill_slots[m*TcMacroBits+:TcMacroBits]),
          .rdata(read_slots[w][m*TcMacroBits+:TcMacroBits])
      );
    end

    dsc_ram #(
        .DEPTH(TcSets),
        .WIDTH(TcMacroBits)
    ) u_header_ram (
        .clk  (clk),
        .ce   (ram_ce),
        .we   (ram_we),
        .addr (ram_addr),
        .wdata(fill_header),
        .rdata(read_header[w])
    );

    assign event_if.way_enable[w] = ram_ce;
  end

  // ===========================================================================
  // F2 stage
  // ===========================================================================


  always_ff @(posedge state_clk) begin
    if (!rst_n) begin
      f2_valid_q <= 1'b0;
      f2_hit     <= 1'b0;
    end else begin
      f2_valid_q <= accept;
      f2_hit     <= lookup_read;
    end
  end

  // The flop can hold anything before the first edge of a reset, so every
  // output and the ready logic see it through rst_n
  assign f2_valid = rst_n && f2_valid_q;

  dsc_clock_gate u_f2_gate (
      .clk        (clk),
      .enable     (accept),
      .test_enable(1'b0),
      .gated_clk  (f2_clk)
  );

  always_ff @(posedge f2_clk) begin
    if (accept) begin
      f2_thread   <= treq_thread;
      f2_set      <= req_set;
      f2_way      <= hit_way;
      f2_branches <= hit_branches;
      f2_count    <= hit_count;
      f2_fetch_id <= treq_fetch_id;
      f2_ctx      <= treq_ctx;
    end
  end

  tline_t f2_line;

  assign f2_line.slot = read_slots[f2_way];
  assign f2_line.head = read_header[f2_way];

  for (genvar t = 0; t < NumThreads; t++) begin : g_f2_thread
    assign f2_line_of[t] = f2_valid && f2_hit && (f2_thread == thread_t'(t));
    assign f2_miss_of[t] = f2_valid && !f2_hit && (f2_thread == thread_t'(t));
  end

  assign line_if.valid    = f2_valid && f2_hit;
  assign line_if.thread   = f2_thread;
  assign line_if.line     = f2_line;
  assign line_if.fetch_id = f2_fetch_id;
  assign line_if.ctx      = f2_ctx;

  assign tresp_valid      = f2_valid;
  assign tresp_thread     = f2_thread;
  assign tresp_hit        = f2_hit;
  assign tresp_branches   = f2_hit ? f2_branches : 2'd0;
  assign tresp_count      = f2_hit ? f2_count : 5'd0;
  assign tresp_indirect   = f2_hit && f2_line.head.ends_indirect;
  assign tresp_next_pc    = f2_hit ? f2_line.head.next_pc : '0;
  assign tresp_fetch_id   = f2_fetch_id;

  // ===========================================================================
  // Outstanding decode block
  // ===========================================================================

  // A miss holds the thread's requests until its decode block is in the queue.
  // A partial flush drops only requests taken before its resolution cycle, so
  // the miss of the request taken in that cycle stays outstanding through it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      for (int t = 0; t < NumThreads; t++) begin
        if (redirect[t] || (flush_if.valid[t] && (flush_if.all[t] || !f2_miss_of[t]))) begin
          outstanding[t] <= 1'b0;
        end else if (f2_miss_of[t]) begin
          outstanding[t] <= 1'b1;
        end else if (line_if.block_done[t]) begin
          outstanding[t] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Events
  // ===========================================================================

  for (genvar t = 0; t < NumThreads; t++) begin : g_event
    assign event_if.lookup[t] = f2_valid && (f2_thread == thread_t'(t));
    assign event_if.hit[t]    = f2_valid && f2_hit && (f2_thread == thread_t'(t));
  end

endmodule
