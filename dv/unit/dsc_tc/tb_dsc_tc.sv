// =============================================================================
// tb_dsc_tc.sv : trace cache testbench against a lookup and replacement model
// =============================================================================

module tb_dsc_tc;
  import dsc_pkg::*;
  import dsc_tb_pkg::*;

  localparam int Sets = TcSets;
  localparam int Ways = TcWays;
  localparam int WatchdogCycles = 200000;

  // ===========================================================================
  // Clock, reset, ports
  // ===========================================================================

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  logic                        treq_valid;
  thread_t                     treq_thread;
  pc_t                         treq_pc;
  logic [TraceMaxBranches-1:0] treq_dirs;
  fetch_id_t                   treq_fetch_id;
  ctx_t                        treq_ctx;
  logic [NumThreads-1:0]       treq_ready;
  logic                        tresp_valid;
  thread_t                     tresp_thread;
  logic                        tresp_hit;
  logic [1:0]                  tresp_branches;
  logic [4:0]                  tresp_count;
  logic                        tresp_indirect;
  pc_t                         tresp_next_pc;
  fetch_id_t                   tresp_fetch_id;

  dsc_line_if    line_if ();
  dsc_fill_if    fill_if ();
  dsc_flush_if   flush_if ();
  dsc_resolve_if resolve_if ();
  dsc_ctrl_if    ctrl_if ();
  dsc_event_if   event_if ();

  dsc_tc dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .treq_valid    (treq_valid),
      .treq_thread   (treq_thread),
      .treq_pc       (treq_pc),
      .treq_dirs     (treq_dirs),
      .treq_fetch_id (treq_fetch_id),
      .treq_ctx      (treq_ctx),
      .treq_ready    (treq_ready),
      .tresp_valid   (tresp_valid),
      .tresp_thread  (tresp_thread),
      .tresp_hit     (tresp_hit),
      .tresp_branches(tresp_branches),
      .tresp_count   (tresp_count),
      .tresp_indirect(tresp_indirect),
      .tresp_next_pc (tresp_next_pc),
      .tresp_fetch_id(tresp_fetch_id),
      .line_if       (line_if),
      .fill_if       (fill_if),
      .flush_if      (flush_if),
      .resolve_if    (resolve_if),
      .ctrl_if       (ctrl_if),
      .event_if      (event_if)
  );

  // Tag clock enable as the power manager drives it, now and then held high
  bit   tc_clock_extra;
  logic treq_valid_q;

  always @(posedge clk) treq_valid_q <= rst_n && treq_valid;

  assign ctrl_if.tc_clock_en = !rst_n || treq_valid || treq_valid_q || fill_if.valid ||
                               flush_if.invalidate || tc_clock_extra;

  // ===========================================================================
  // Failure reporting
  // ===========================================================================

  int cycle = 0;

  task automatic fail(string msg);
    log_error(cycle, msg);
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    #(WatchdogCycles * 10);
    $display("FAIL tb_dsc_tc: watchdog expired");
    $fatal(1);
  end

  // ===========================================================================
  // Reference model
  // ===========================================================================

  typedef struct {
    bit                          valid;
    thread_t                     thread;
    logic [TcPcTagWidth-1:0]     pc_tag;
    ctx_t                        ctx;
    logic [1:0]                  branches;
    logic [TraceMaxBranches-1:0] dirs;
    logic [4:0]                  count;
    tline_t                      line;
  } way_t;

  way_t     m_way [Sets][Ways];
  bit       m_claimed;
  bit       m_looked;
  bit       m_look_resident;
  int       m_look_set;
  int       m_fill_wait;
  int       m_claim_way;
  int       m_claim_set;
  int       m_f2_set;
  int       m_f2_way;
  bit [2:0] m_plru[Sets];
  bit       m_out [NumThreads];
  bit       m_due [NumThreads];

  // F2 as the model sees it
  bit        m_f2_valid;
  thread_t   m_f2_thread;
  bit        m_f2_hit;
  tline_t    m_f2_line;
  logic [1:0] m_f2_branches;
  logic [4:0] m_f2_count;
  fetch_id_t m_f2_fetch_id;
  ctx_t      m_f2_ctx;

  int n_lookups, n_hits, n_fills, n_fill_waits, n_invalidates, n_bubbles, n_multi;
  int n_pair_redirects;
  int n_due_taken;
  int n_fill_drops;
  int n_resident;
  int n_meet_claim, n_meet_write;
  int n_flush_cycle_miss;

  function automatic int set_of(pc_t pc);
    return int'(pc[TcSetWidth:1]);
  endfunction

  function automatic logic [TcPcTagWidth-1:0] tag_of(pc_t pc);
    return pc[PcWidth-1:TcSetWidth+1];
  endfunction

  // A way hits when its thread, PC, context and the directions of its own
  // branches match; the one holding most uops wins, lowest way on a tie
  function automatic int model_lookup(thread_t thread, pc_t pc, ctx_t ctx,
                                      logic [2:0] dirs);
    int s = set_of(pc);
    int best = -1;
    for (int w = 0; w < Ways; w++) begin
      bit ok;
      ok = m_way[s][w].valid && !(m_claimed && m_claim_set == s && m_claim_way == w) &&
           m_way[s][w].thread == thread &&
           m_way[s][w].pc_tag == tag_of(pc) && m_way[s][w].ctx == ctx;
      for (int b = 0; b < int'(m_way[s][w].branches); b++)
        if (m_way[s][w].dirs[b] != dirs[b]) ok = 0;
      if (ok && best >= 0) n_multi++;
      if (ok && (best < 0 || m_way[s][w].count > m_way[s][best].count)) best = w;
    end
    return best;
  endfunction

  // Same trace first, then the lowest invalid way, then the tree's victim
  function automatic int model_victim(int s, ttag_t tag);
    for (int w = 0; w < Ways; w++)
      if (m_way[s][w].valid && m_way[s][w].thread == tag.thread &&
          m_way[s][w].pc_tag == tag.pc_tag && m_way[s][w].ctx == tag.ctx &&
          m_way[s][w].branches == tag.branches && m_way[s][w].dirs == tag.dirs)
        return w;
    for (int w = 0; w < Ways; w++) if (!m_way[s][w].valid) return w;
    if (m_plru[s][0]) return m_plru[s][2] ? 3 : 2;
    return m_plru[s][1] ? 1 : 0;
  endfunction

  function automatic bit [2:0] touch(bit [2:0] bits, int w);
    if (w < 2) begin
      bits[0] = 1;
      bits[1] = (w == 0);
    end else begin
      bits[0] = 0;
      bits[2] = (w == 2);
    end
    return bits;
  endfunction

  // ===========================================================================
  // Cycle check: expected outputs from the model, then the model steps
  // ===========================================================================

  bit check_en = 0;
  int accepted_count = 0;
  int lookup_victim_conflicts = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < Sets; s++) begin
        m_plru[s] = '0;
        for (int w = 0; w < Ways; w++) m_way[s][w].valid = 0;
      end
      m_out[0] = 0;
      m_out[1] = 0;
      m_due[0] = 0;
      m_due[1] = 0;
      m_f2_valid = 0;
      m_claimed = 0;
      m_looked = 0;
      m_fill_wait = 0;
      if (treq_ready != '0) fail("request ready during reset");
      if (fill_if.ready) fail("fill ready during reset");
    end else if (check_en) begin
      bit [NumThreads-1:0] redirect, exp_ready;
      bit accept, hit, exp_fill_ready, fill_write, claim, bubble, look, take_resident;
      int way, s_req, s_fill, victim;

      // F2 outputs
      if (tresp_valid !== m_f2_valid) fail("tresp_valid");
      if (m_f2_valid) begin
        if (tresp_thread !== m_f2_thread) fail("tresp_thread");
        if (tresp_hit !== m_f2_hit) fail($sformatf("tresp_hit %0d want %0d", tresp_hit, m_f2_hit));
        if (tresp_fetch_id !== m_f2_fetch_id) fail("tresp_fetch_id");
        if (tresp_branches !== (m_f2_hit ? m_f2_branches : 2'd0)) fail("tresp_branches");
        if (tresp_count !== (m_f2_hit ? m_f2_count : 5'd0)) fail("tresp_count");
        if (tresp_indirect !== (m_f2_hit && m_f2_line.head.ends_indirect)) fail("tresp_indirect");
        if (tresp_next_pc !== (m_f2_hit ? m_f2_line.head.next_pc : '0)) fail("tresp_next_pc");
        if (event_if.lookup !== (2'b01 << m_f2_thread)) fail("lookup event");
        if (event_if.hit !== (m_f2_hit ? (2'b01 << m_f2_thread) : 2'b00)) fail("hit event");
      end else if (event_if.lookup !== '0 || event_if.hit !== '0) fail("idle events");
      if (line_if.valid !== (m_f2_valid && m_f2_hit)) fail("line valid");
      if (m_f2_valid && m_f2_hit) begin
        if (line_if.line !== m_f2_line) fail("line content");
        if (line_if.thread !== m_f2_thread) fail("line thread");
        if (line_if.ctx !== m_f2_ctx) fail("line ctx");
        if (line_if.fetch_id !== m_f2_fetch_id) fail("line fetch id");
      end

      // Request ready; a fill that has waited four cycles closes the port once.
      // A redirect takes the port, thread 0 first, and a thread redirected in
      // the cycle before without its request taken comes next, past a partial
      // flush of its own.
      bubble = m_claimed && ctrl_if.fill_clock_en && m_fill_wait >= 4;
      for (int t = 0; t < NumThreads; t++)
        redirect[t] = resolve_if.early_valid[t] && resolve_if.early_res[t].mispredict;
      for (int t = 0; t < NumThreads; t++) begin
        bit f2_line, f2_miss, normal, due;
        f2_line = m_f2_valid && m_f2_hit && m_f2_thread == t;
        f2_miss = m_f2_valid && !m_f2_hit && m_f2_thread == t;
        normal = !m_out[t] && !f2_miss && (int'(line_if.lines_free[t]) > int'(f2_line));
        due = m_due[t] && redirect == '0 && (t == 0 || !m_due[0]);
        exp_ready[t] = ctrl_if.trace_en && !flush_if.invalidate &&
                       ((!flush_if.valid[t] && redirect[t] && (t == 0 || !redirect[0])) ||
                        (!(flush_if.valid[t] && flush_if.all[t]) && due && !bubble) ||
                        (!flush_if.valid[t] && normal && !redirect[1-t] && !m_due[1-t] && !bubble));
      end

      if (redirect == '1 && !flush_if.valid[0] && !flush_if.invalidate && ctrl_if.trace_en)
        n_pair_redirects++;
      if (treq_ready !== exp_ready)
        fail($sformatf("treq_ready %b want %b", treq_ready, exp_ready));

      accept = treq_valid && exp_ready[treq_thread];
      if (accept && m_due[treq_thread]) n_due_taken++;
      for (int t = 0; t < NumThreads; t++) m_due[t] = redirect[t] && !(accept && treq_thread == t);
      s_req = set_of(treq_pc);
      way = accept ? model_lookup(treq_thread, treq_pc, treq_ctx, treq_dirs) : -1;
      hit = way >= 0;

      // The hit of last cycle's lookup is recorded now, before a claim
      if (m_f2_valid && m_f2_hit) m_plru[m_f2_set] = touch(m_plru[m_f2_set], m_f2_way);

      // Fill: a look at the set, a claim of the victim way, then the write
      // when no lookup reads it; a trace resident with its count is taken at once
      s_fill = int'(fill_if.set);
      look = fill_if.valid && !m_looked && !m_claimed && ctrl_if.trace_en &&
             ctrl_if.fill_clock_en && !flush_if.invalidate;
      claim = m_looked && !m_look_resident && ctrl_if.trace_en && ctrl_if.fill_clock_en &&
              !flush_if.invalidate;
      take_resident = m_looked && m_look_resident && ctrl_if.trace_en && ctrl_if.fill_clock_en &&
                      !flush_if.invalidate;
      victim = claim ? model_victim(m_look_set, fill_if.tag) : 0;
      exp_fill_ready = ctrl_if.trace_en && ctrl_if.fill_clock_en &&
                       ((m_claimed && !accept) || (m_looked && m_look_resident));
      if (fill_if.ready !== exp_fill_ready)
        fail($sformatf("fill ready %0d want %0d", fill_if.ready, exp_fill_ready));
      if (fill_if.ready && (fill_if.resident !== (m_looked && m_look_resident)))
        fail("fill resident flag");
      if (fill_if.valid && m_claimed && accept) n_fill_waits++;
      if (bubble) n_bubbles++;
      if (m_f2_valid && !m_f2_hit && flush_if.valid[m_f2_thread] && !flush_if.all[m_f2_thread])
        n_flush_cycle_miss++;
      fill_write = fill_if.valid && m_claimed && exp_fill_ready && !flush_if.invalidate;
      if (take_resident) n_resident++;
      if (flush_if.invalidate && m_f2_valid && m_f2_hit) begin
        if (m_looked && !m_look_resident) n_meet_claim++;
        if (m_claimed && exp_fill_ready && fill_if.valid) n_meet_write++;
      end

      // Model step
      m_f2_valid = accept;
      if (accept) begin
        accepted_count++;
        n_lookups++;
        m_f2_thread = treq_thread;
        m_f2_hit = hit;
        m_f2_fetch_id = treq_fetch_id;
        m_f2_ctx = treq_ctx;
        m_f2_set = s_req;
        m_f2_way = way;
        if (hit) begin
          n_hits++;
          m_f2_line = m_way[s_req][way].line;
          m_f2_branches = m_way[s_req][way].branches;
          m_f2_count = m_way[s_req][way].count;
        end
      end
      if (m_claimed && !ctrl_if.trace_en) begin
        // A disabled trace path drops the claimed fill and frees its way
        n_fill_drops++;
        m_way[m_claim_set][m_claim_way].valid = 0;
        m_claimed = 0;
        m_fill_wait = 0;
      end else if (claim) begin
        m_way[m_look_set][victim].valid = 1;
        m_claim_set = m_look_set;
        m_way[m_look_set][victim].thread = fill_if.tag.thread;
        m_way[m_look_set][victim].pc_tag = fill_if.tag.pc_tag;
        m_way[m_look_set][victim].ctx = fill_if.tag.ctx;
        m_way[m_look_set][victim].branches = fill_if.tag.branches;
        m_way[m_look_set][victim].dirs = fill_if.tag.dirs;
        m_way[m_look_set][victim].count = fill_if.tag.count;
        m_plru[m_look_set] = touch(m_plru[m_look_set], victim);
        m_claimed = 1;
        m_claim_way = victim;
        m_fill_wait = 0;
      end else if (fill_write) begin
        n_fills++;
        m_way[m_claim_set][m_claim_way].line = fill_if.line;
        m_claimed = 0;
      end else if (m_claimed && m_fill_wait != 7) m_fill_wait++;
      if (look) begin
        m_look_set = s_fill;
        m_look_resident = 0;
        for (int w = 0; w < Ways; w++)
          if (m_way[s_fill][w].valid && m_way[s_fill][w].thread == fill_if.tag.thread &&
              m_way[s_fill][w].pc_tag == fill_if.tag.pc_tag && m_way[s_fill][w].ctx == fill_if.tag.ctx &&
              m_way[s_fill][w].branches == fill_if.tag.branches &&
              m_way[s_fill][w].dirs == fill_if.tag.dirs && m_way[s_fill][w].count == fill_if.tag.count)
            m_look_resident = 1;
        m_looked = 1;
      end else if (claim || take_resident || !fill_if.valid) m_looked = 0;
      if (!ctrl_if.trace_en) m_looked = 0;
      if (flush_if.invalidate) begin
        n_invalidates++;
        m_looked = 0;
        m_claimed = 0;
        m_fill_wait = 0;
        for (int s = 0; s < Sets; s++) for (int w = 0; w < Ways; w++) m_way[s][w].valid = 0;
      end
      // A partial flush drops only the requests taken before its resolution
      // cycle, so a miss shown in it belongs to the correct path
      for (int t = 0; t < NumThreads; t++) begin
        bit miss_now;
        miss_now = tresp_valid && !tresp_hit && tresp_thread == t;
        if (redirect[t] || (flush_if.valid[t] && flush_if.all[t])) m_out[t] = 0;
        else if (miss_now) m_out[t] = 1;
        else if (flush_if.valid[t] || line_if.block_done[t]) m_out[t] = 0;
      end
    end
  end

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================

  // Start PCs of a small pool, so that lookups hit; two share each set
  pc_t pc_pool[16];
  ctx_t ctx_pool[2];

  task automatic idle_inputs();
    treq_valid = 0;
    treq_thread = 0;
    treq_pc = '0;
    treq_dirs = '0;
    treq_fetch_id = '0;
    treq_ctx = '0;
    fill_if.valid = 0;
    fill_if.set = '0;
    fill_if.tag = '0;
    fill_if.line = '0;
    flush_if.valid = '0;
    flush_if.all = '0;
    flush_if.age = '0;
    flush_if.invalidate = 0;
    flush_if.arch_map = '0;
    flush_if.oldest_valid = '0;
    flush_if.oldest_age = '0;
    resolve_if.early_valid = '0;
    resolve_if.early_res = '0;
    line_if.lines_free = {2'd2, 2'd2};
    line_if.block_done = '0;
    ctrl_if.trace_en = 1;
    ctrl_if.thread_en = 2'b11;
    ctrl_if.policy_rr = 0;
    ctrl_if.rob_cap = '0;
    ctrl_if.sched_cap = '0;
    ctrl_if.replay_threshold = '0;
    ctrl_if.replay_window = '0;
    ctrl_if.decode_hysteresis = '0;
    ctrl_if.decode_en = '0;
    tc_clock_extra = 1;
    ctrl_if.fill_clock_en = 1;
  endtask

  function automatic tline_t random_line(pc_t pc);
    tline_t line;
    logic [$bits(tline_t)-1:0] bits;
    for (int i = 0; i < $bits(tline_t); i += 32) bits[i+:32] = $urandom;
    line = bits;
    line.head.seg_base[0] = pc;
    return line;
  endfunction

  tline_t last_fill_line;

  // Hold a fill until the cache takes it
  task automatic fill(thread_t thread, pc_t pc, ctx_t ctx, logic [1:0] branches,
                      logic [2:0] dirs, logic [4:0] count);
    fill_if.valid = 1;
    fill_if.set = pc[TcSetWidth:1];
    fill_if.tag = '0;
    fill_if.tag.valid = 1;
    fill_if.tag.thread = thread;
    fill_if.tag.pc_tag = tag_of(pc);
    fill_if.tag.ctx = ctx;
    fill_if.tag.branches = branches;
    fill_if.tag.dirs = dirs & ((3'b1 << branches) - 3'b1);
    fill_if.tag.count = count;
    fill_if.line = random_line(pc);
    fill_if.line.head.count = count;
    last_fill_line = fill_if.line;
    do @(posedge clk); while (!fill_if.ready);
    @(negedge clk);
    fill_if.valid = 0;
  endtask

  // Present a request until taken; returns the cycles waited
  task automatic request(thread_t thread, pc_t pc, ctx_t ctx, logic [2:0] dirs,
                         output int waited);
    treq_valid = 1;
    treq_thread = thread;
    treq_pc = pc;
    treq_ctx = ctx;
    treq_dirs = dirs;
    treq_fetch_id = fetch_id_t'($urandom);
    waited = 0;
    while (1) begin
      @(posedge clk);
      if (treq_ready[thread]) break;
      waited++;
    end
    @(negedge clk);
    treq_valid = 0;
  endtask

  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  // The decode blocks of earlier misses are delivered
  task automatic end_blocks();
    @(negedge clk);
    line_if.block_done = 2'b11;
    @(negedge clk);
    line_if.block_done = 2'b00;
  endtask

  // ===========================================================================
  // Outputs in reset, also before the first clock edge
  // ===========================================================================

  int n_reset_checks = 0;

  task automatic check_reset_outputs(string when);
    n_reset_checks++;
    if (tresp_valid !== 1'b0) fail($sformatf("tresp_valid %b in reset (%s)", tresp_valid, when));
    if (line_if.valid !== 1'b0) fail($sformatf("line valid %b in reset (%s)", line_if.valid, when));
    if (treq_ready !== '0) fail($sformatf("treq_ready %b in reset (%s)", treq_ready, when));
    if (fill_if.ready !== 1'b0) fail($sformatf("fill ready %b in reset (%s)", fill_if.ready, when));
    if (event_if.lookup !== '0 || event_if.hit !== '0)
      fail($sformatf("lookup or hit event in reset (%s)", when));
  endtask

  initial begin
    #1;
    check_reset_outputs("time zero");
  end

  always @(negedge clk or negedge rst_n) begin
    #1;
    if (!rst_n) check_reset_outputs("rst_n low");
  end

  // ===========================================================================
  // Directed cases
  // ===========================================================================

  // A request taken just before rst_n falls shows no response in reset
  task automatic case_reset_response();
    int waited;
    request(1, pc_pool[2], ctx_pool[0], 3'b000, waited);
    rst_n = 0;
    #1;
    if (tresp_valid !== 1'b0) fail("response of a request taken before reset shown in reset");
    check_reset_outputs("request in F2");
    repeat (2) @(negedge clk);
    rst_n = 1;
    wait_cycles(2);
  endtask

  // A thread whose queue is full (held at its cap) is not taken, the other is
  task automatic case_ready_at_cap();
    int waited;
    line_if.lines_free = {2'd2, 2'd0};
    treq_valid = 1;
    treq_thread = 0;
    treq_pc = pc_pool[0];
    treq_ctx = ctx_pool[0];
    repeat (6) begin
      @(posedge clk);
      if (treq_ready[0]) fail("ready of a thread at its cap");
      if (!treq_ready[1]) fail("other thread not ready");
    end
    @(negedge clk);
    treq_valid = 0;
    request(1, pc_pool[1], ctx_pool[0], 3'b000, waited);
    if (waited != 0) fail("other thread waited");
    end_blocks();
    // One line free and a hit of the thread in F2: no room for another line
    line_if.lines_free = {2'd2, 2'd1};
    fill(0, pc_pool[2], ctx_pool[0], 0, 0, 5);
    request(0, pc_pool[2], ctx_pool[0], 3'b000, waited);
    treq_valid = 1;
    treq_thread = 0;
    @(posedge clk);
    if (treq_ready[0]) fail("ready with the only free line taken by F2");
    @(negedge clk);
    treq_valid = 0;
    line_if.lines_free = {2'd2, 2'd2};
    wait_cycles(2);
  endtask

  // A miss holds the thread's requests until its decode block is done, also
  // the request right behind the miss
  task automatic case_block_outstanding();
    int waited;
    fill(0, pc_pool[3], ctx_pool[0], 0, 0, 8);
    treq_valid = 1;
    treq_thread = 0;
    treq_pc = pc_pool[4];
    treq_ctx = ctx_pool[1];
    @(posedge clk);
    if (!treq_ready[0]) fail("miss request not ready");
    @(negedge clk);
    treq_pc = pc_pool[3];
    treq_ctx = ctx_pool[0];
    repeat (5) begin
      @(posedge clk);
      if (treq_ready[0]) fail("hit taken while a decode block is outstanding");
    end
    @(negedge clk);
    line_if.block_done = 2'b01;
    @(negedge clk);
    line_if.block_done = 2'b00;
    @(posedge clk);
    if (!treq_ready[0]) fail("not ready after block done");
    @(negedge clk);
    treq_valid = 0;
    wait_cycles(2);
    // A flush of the thread also ends the outstanding block
    request(1, pc_pool[5], ctx_pool[1], 3'b000, waited);
    wait_cycles(1);
    flush_if.valid = 2'b10;
    @(negedge clk);
    flush_if.valid = 2'b00;
    request(1, pc_pool[5], ctx_pool[1], 3'b000, waited);
    if (waited != 0) fail("flush did not end the outstanding block");
    end_blocks();
  endtask

  // Present a fill without waiting for it
  task automatic present_fill(thread_t thread, pc_t pc, ctx_t ctx, logic [1:0] branches,
                              logic [2:0] dirs, logic [4:0] count);
    fill_if.valid = 1;
    fill_if.set = pc[TcSetWidth:1];
    fill_if.tag = '0;
    fill_if.tag.valid = 1;
    fill_if.tag.thread = thread;
    fill_if.tag.pc_tag = tag_of(pc);
    fill_if.tag.ctx = ctx;
    fill_if.tag.branches = branches;
    fill_if.tag.dirs = dirs;
    fill_if.tag.count = count;
    fill_if.line = random_line(pc);
    fill_if.line.head.count = count;
  endtask

  // After an invalidate the trace misses, and a new install of it hits
  task automatic check_gone_then_refill(pc_t pc, logic [2:0] dirs);
    int waited;
    request(1, pc, ctx_pool[0], dirs, waited);
    @(posedge clk);
    if (tresp_hit) fail("trace hit after the invalidate");
    @(negedge clk);
    end_blocks();
    fill(1, pc, ctx_pool[0], 1, dirs, 11);
    request(1, pc, ctx_pool[0], dirs, waited);
    @(posedge clk);
    if (!tresp_hit || line_if.line !== last_fill_line) fail("new install after the invalidate not found");
    @(negedge clk);
  endtask

  // fence.i meets a line being read in F2 and a fill claiming that line's way
  task automatic case_invalidate_read_claim();
    int meets;
    pc_t pc;
    tline_t old_line;
    pc = pc_pool[6];
    meets = n_meet_claim;
    fill(1, pc, ctx_pool[0], 1, 3'b001, 12);
    old_line = last_fill_line;
    // Same trace with another count: it looks at the set while the old line
    // is looked up, and claims that way in the next cycle
    present_fill(1, pc, ctx_pool[0], 1, 3'b001, 14);
    treq_valid = 1;
    treq_thread = 1;
    treq_pc = pc;
    treq_ctx = ctx_pool[0];
    treq_dirs = 3'b001;
    @(posedge clk);
    if (!treq_ready[1]) fail("lookup not taken beside the fill look");
    @(negedge clk);
    treq_valid = 0;
    flush_if.invalidate = 1;
    @(posedge clk);
    if (!tresp_hit || !line_if.valid) fail("line in F2 lost to the invalidate");
    if (line_if.line !== old_line) fail("line in F2 changed by the fill");
    if (dut.way_claim != '0) fail("fill claimed in the invalidate cycle");
    if (treq_ready != '0) fail("request ready during the invalidate");
    @(negedge clk);
    flush_if.invalidate = 0;
    fill_if.valid = 0;
    if (n_meet_claim != meets + 1) fail("invalidate did not meet a claim and a line in F2");
    check_gone_then_refill(pc, 3'b001);
  endtask

  // fence.i meets a line being read in F2 and the write of a claimed fill
  task automatic case_invalidate_read_write();
    int meets;
    pc_t pc;
    tline_t old_line;
    pc = pc_pool[6];
    meets = n_meet_write;
    fill(1, pc, ctx_pool[0], 1, 3'b001, 12);
    old_line = last_fill_line;
    present_fill(1, pc, ctx_pool[0], 1, 3'b001, 13);
    @(posedge clk);
    @(negedge clk);
    // The claim cycle takes a lookup of the old line, which is still visible
    treq_valid = 1;
    treq_thread = 1;
    treq_pc = pc;
    treq_ctx = ctx_pool[0];
    treq_dirs = 3'b001;
    @(posedge clk);
    if (!treq_ready[1]) fail("lookup not taken beside the claim");
    if (dut.way_claim == '0) fail("fill not claimed beside the lookup");
    @(negedge clk);
    treq_valid = 0;
    flush_if.invalidate = 1;
    @(posedge clk);
    if (!tresp_hit || line_if.line !== old_line) fail("line in F2 lost or changed by the invalidate");
    if (dut.way_write != '0) fail("fill written in the invalidate cycle");
    @(negedge clk);
    flush_if.invalidate = 0;
    fill_if.valid = 0;
    if (n_meet_write != meets + 1) fail("invalidate did not meet a fill write and a line in F2");
    check_gone_then_refill(pc, 3'b001);
  endtask

  // A trace installed again with its count is taken without a claim or a
  // write, and stays visible to lookups meanwhile
  task automatic case_resident_install();
    int resident, waited;
    pc_t pc;
    tline_t old_line;
    pc = pc_pool[9];
    resident = n_resident;
    fill(0, pc, ctx_pool[1], 0, 0, 10);
    old_line = last_fill_line;
    present_fill(0, pc, ctx_pool[1], 0, 0, 10);
    treq_valid = 1;
    treq_thread = 0;
    treq_pc = pc;
    treq_ctx = ctx_pool[1];
    treq_dirs = 0;
    for (int c = 0; c < 3; c++) begin
      bit taken;
      @(posedge clk);
      if (!treq_ready[0]) fail("lookup held by a resident install");
      if (dut.way_write != '0 || dut.way_claim != '0) fail("resident install claimed or written");
      if (c > 0 && (!tresp_hit || line_if.line !== old_line)) fail("resident trace hidden by its install");
      taken = fill_if.valid && fill_if.ready;
      @(negedge clk);
      if (taken) fill_if.valid = 0;
    end
    treq_valid = 0;
    fill_if.valid = 0;
    if (n_resident != resident + 1) fail("resident install not taken");
    @(posedge clk);
    @(negedge clk);
  endtask

  // The trace path is disabled with a fill looking at its set or claimed: the
  // fill is dropped, a claimed way freed, and nothing is written
  task automatic case_fill_disabled();
    int waited, drops;
    pc_t pc;
    pc = pc_pool[5];
    for (int claimed = 0; claimed < 2; claimed++) begin
      drops = n_fill_drops;
      present_fill(0, pc, ctx_pool[1], 0, 0, 9);
      repeat (1 + claimed) begin
        @(posedge clk);
        if (fill_if.ready) fail("fill written without a claim");
        @(negedge clk);
      end
      ctrl_if.trace_en = 0;
      @(posedge clk);
      if (fill_if.ready) fail("fill ready with the trace path disabled");
      if (dut.way_write != '0 || dut.way_claim != '0) fail("fill claimed or written with the trace path disabled");
      @(negedge clk);
      fill_if.valid = 0;
      ctrl_if.trace_en = 1;
      if (n_fill_drops != drops + claimed) fail("claimed fill not dropped when the trace path was disabled");
      request(0, pc, ctx_pool[1], 3'b000, waited);
      @(posedge clk);
      if (tresp_hit) fail("dropped fill hit");
      @(negedge clk);
      end_blocks();
    end
  endtask

  // A fill looks at its set and claims its way beside lookups, and after four
  // more cycles the request port closes for one cycle to write it
  task automatic case_fill_meets_lookup();
    int waited, writes_at;
    pc_t a, b;
    a = pc_pool[7];
    b = pc_pool[8];
    fill(0, a, ctx_pool[0], 0, 0, 6);
    fill_if.valid = 1;
    fill_if.set = b[TcSetWidth:1];
    fill_if.tag = '0;
    fill_if.tag.valid = 1;
    fill_if.tag.thread = 0;
    fill_if.tag.pc_tag = tag_of(b);
    fill_if.tag.ctx = ctx_pool[0];
    fill_if.tag.count = 7;
    fill_if.line = random_line(b);
    @(posedge clk);
    if (fill_if.ready) fail("fill written without a claim");
    @(negedge clk);
    treq_valid = 1;
    treq_thread = 0;
    treq_pc = a;
    treq_ctx = ctx_pool[0];
    treq_dirs = 0;
    writes_at = -1;
    for (int c = 0; c < 8 && writes_at < 0; c++) begin
      @(posedge clk);
      if (fill_if.ready) begin
        writes_at = c;
        if (treq_ready != '0) fail("fill written beside a lookup");
      end else if (!treq_ready[0]) fail("lookup held with the fill not written");
      @(negedge clk);
    end
    if (writes_at != 5) fail($sformatf("fill written after %0d lookups, want 5", writes_at));
    treq_valid = 0;
    fill_if.valid = 0;
    request(0, b, ctx_pool[0], 0, waited);
    @(posedge clk);
    if (!tresp_hit) fail("fill after the wait not found");
    @(negedge clk);
    wait_cycles(1);
  endtask

  // Invalid ways fill first, then the pseudo-LRU way is replaced
  task automatic case_plru();
    int waited;
    pc_t p[5];
    int hits;
    for (int i = 0; i < 5; i++) p[i] = {pc_pool[9][PcWidth-1:13] + 26'(i + 1), pc_pool[9][12:0]};
    flush_if.invalidate = 1;
    @(negedge clk);
    flush_if.invalidate = 0;
    for (int i = 0; i < 4; i++) fill(1, p[i], ctx_pool[1], 0, 0, 5'(3 + i));
    // Touch ways 0 and 2, so way 1 is the victim
    request(1, p[0], ctx_pool[1], 0, waited);
    request(1, p[2], ctx_pool[1], 0, waited);
    fill(1, p[4], ctx_pool[1], 0, 0, 9);
    hits = 0;
    for (int i = 0; i < 5; i++) begin
      request(1, p[i], ctx_pool[1], 0, waited);
      @(posedge clk);
      if (tresp_hit) hits++;
      else if (i != 1) fail($sformatf("trace %0d evicted instead of the pseudo-LRU way", i));
      @(negedge clk);
      end_blocks();
    end
    if (hits != 4) fail("replacement left other than four traces");
  endtask

  // One lookup a cycle with room for the lines
  task automatic case_throughput();
    int taken, hits;
    for (int i = 0; i < 4; i++) fill(thread_t'(i % 2), pc_pool[10+i], ctx_pool[0], 0, 0, 16);
    taken = 0;
    hits = 0;
    treq_valid = 1;
    treq_ctx = ctx_pool[0];
    treq_dirs = 0;
    // Both threads, then thread 0 alone, every lookup a hit
    for (int c = 0; c < 128; c++) begin
      treq_pc = pc_pool[10 + (c < 64 ? c % 4 : 2 * (c % 2))];
      treq_thread = thread_t'(c < 64 ? (c % 4) % 2 : 0);
      @(posedge clk);
      if (treq_ready[treq_thread]) taken++;
      if (tresp_valid && tresp_hit) hits++;
      @(negedge clk);
    end
    treq_valid = 0;
    @(posedge clk);
    if (tresp_valid && tresp_hit) hits++;
    @(negedge clk);
    if (taken != 128 || hits != 128) fail($sformatf("%0d lookups, %0d hits in 128 cycles", taken, hits));
    wait_cycles(2);
  endtask

  // One request beside the given redirects, then its response or none
  task automatic redirect_lookup(logic [NumThreads-1:0] redirects, logic [NumThreads-1:0][1:0] free,
                                 thread_t thread, pc_t pc, logic [NumThreads-1:0] want,
                                 bit answered);
    line_if.lines_free = free;
    resolve_if.early_valid = redirects;
    for (int t = 0; t < NumThreads; t++) resolve_if.early_res[t].mispredict = redirects[t];
    treq_valid = 1;
    treq_thread = thread;
    treq_pc = pc;
    @(posedge clk);
    if (treq_ready != want)
      fail($sformatf("ready %b beside redirects %b, want %b", treq_ready, redirects, want));
    @(negedge clk);
    resolve_if.early_valid = '0;
    resolve_if.early_res = '0;
    treq_valid = 0;
    line_if.lines_free = {2'd2, 2'd2};
    @(posedge clk);
    if (tresp_valid != answered || (answered && tresp_thread != thread))
      fail($sformatf("request of thread %0d beside redirects %b %s", thread, redirects,
                     answered ? "not answered" : "taken"));
    @(negedge clk);
  endtask

  // A mispredict takes the port for its thread in the resolution cycle, past a
  // full queue and an outstanding block, and holds off the other thread. Of
  // two redirects, thread 0 takes the port and thread 1 is held.
  task automatic case_redirect_priority();
    int waited;
    request(0, pc_pool[14], ctx_pool[1], 3'b000, waited);
    wait_cycles(1);
    redirect_lookup(2'b01, {2'd2, 2'd0}, 0, pc_pool[15], 2'b01, 1);
    end_blocks();
    redirect_lookup(2'b11, {2'd0, 2'd0}, 1, pc_pool[13], 2'b01, 0);
    end_blocks();
    due_lookup(1, pc_pool[13], 0);
    due_lookup(1, pc_pool[12], 1);
  endtask

  // The cycle after a pair of redirects, the thread left without the port is
  // taken beside the partial flush of both threads, unless a full flush of its
  // own closes its port. Thread 0 is taken in the redirect cycle.
  task automatic due_lookup(thread_t thread, pc_t pc, bit full);
    resolve_if.early_valid = 2'b11;
    resolve_if.early_res[0].mispredict = 1;
    resolve_if.early_res[1].mispredict = 1;
    treq_valid = 1;
    treq_thread = 0;
    treq_pc = pc;
    @(posedge clk);
    if (treq_ready != 2'b01) fail($sformatf("ready %b beside a pair of redirects", treq_ready));
    @(negedge clk);
    resolve_if.early_valid = '0;
    resolve_if.early_res = '0;
    treq_thread = thread;
    flush_if.valid = 2'b11;
    flush_if.all = full ? (2'b01 << thread) : 2'b00;
    @(posedge clk);
    if (treq_ready != (full ? 2'b00 : (2'b01 << thread)))
      fail($sformatf("ready %b in the cycle after a pair of redirects", treq_ready));
    @(negedge clk);
    flush_if.valid = '0;
    flush_if.all = '0;
    treq_valid = 0;
    @(posedge clk);
    if (tresp_valid != !full || (!full && tresp_thread != thread))
      fail($sformatf("request after a pair of redirects %s", full ? "taken" : "not answered"));
    @(negedge clk);
    end_blocks();
  endtask

  // The correct-path request of a resolved thread misses, taken in the
  // resolution cycle (thread 0) or in the partial flush cycle with the kept
  // priority (thread 1 of a pair). The miss is shown, its block is outstanding
  // and the thread's next request waits for the end of the block.
  task automatic case_flush_cycle_miss();
    int seen;
    ctx_t fresh;
    fresh = '{virt: 1'b1, asid: 16'h0777};
    seen = n_flush_cycle_miss;
    for (int pair = 0; pair < 2; pair++) begin
      thread_t late;
      logic [NumThreads-1:0] held;
      late = thread_t'(pair);
      held = pair ? 2'b11 : 2'b01;
      end_blocks();

      // Cycle 0: thread 0 resolves, alone or beside thread 1, and misses
      resolve_if.early_valid = held;
      for (int t = 0; t < NumThreads; t++) resolve_if.early_res[t].mispredict = held[t];
      treq_valid = 1;
      treq_thread = 0;
      treq_pc = pc_pool[4];
      treq_ctx = fresh;
      treq_dirs = 0;
      @(posedge clk);
      if (treq_ready != 2'b01) fail($sformatf("ready %b in the resolution cycle", treq_ready));
      @(negedge clk);

      // Cycle 1: the partial flush shows thread 0's miss; thread 1 of a pair
      // is taken with its kept priority and misses too
      resolve_if.early_valid = '0;
      resolve_if.early_res = '0;
      flush_if.valid = held;
      flush_if.all = '0;
      treq_thread = late;
      treq_pc = pc_pool[5];
      @(posedge clk);
      if (!tresp_valid || tresp_hit || tresp_thread != 0)
        fail("miss of the resolution cycle's request not shown in the flush cycle");
      if ((treq_ready & held) != (pair ? 2'b10 : 2'b00))
        fail($sformatf("ready %b in the partial flush cycle", treq_ready));
      @(negedge clk);
      flush_if.valid = '0;

      // Next requests of both threads wait for their blocks
      treq_pc = pc_pool[3];
      treq_ctx = ctx_pool[0];
      for (int c = 0; c < 4; c++) begin
        treq_thread = thread_t'(c % 2);
        @(posedge clk);
        if (c == 0 && pair && (!tresp_valid || tresp_hit || tresp_thread != 1))
          fail("miss of the kept-priority request not shown");
        if ((treq_ready & held) != '0)
          fail($sformatf("ready %b with decode blocks %b outstanding", treq_ready, held));
        @(negedge clk);
      end
      for (int t = NumThreads - 1; t >= 0; t--) begin
        if (!held[t]) continue;
        treq_thread = thread_t'(t);
        line_if.block_done = 2'b01 << t;
        @(posedge clk);
        if (treq_ready[t]) fail($sformatf("thread %0d ready beside its block end", t));
        @(negedge clk);
        line_if.block_done = '0;
        @(posedge clk);
        if (!treq_ready[t]) fail($sformatf("thread %0d not ready after its block end", t));
        @(negedge clk);
        treq_valid = 0;
        @(negedge clk);
        treq_valid = 1;
      end
      treq_valid = 0;
      end_blocks();
    end
    if (n_flush_cycle_miss != seen + 2)
      fail($sformatf("%0d misses shown in a partial flush cycle, want 2", n_flush_cycle_miss - seen));
  endtask

  // ===========================================================================
  // Random traffic
  // ===========================================================================

  task automatic random_traffic(int cycles, int seed);
    int fill_hold;
    void'($urandom(seed));
    fill_hold = 0;
    for (int c = 0; c < cycles; c++) begin
      // Request
      treq_valid = $urandom_range(0, 99) < 70;
      treq_thread = thread_t'($urandom_range(0, 1));
      treq_pc = pc_pool[$urandom_range(0, 15)];
      treq_ctx = ctx_pool[$urandom_range(0, 1)];
      treq_dirs = 3'($urandom);
      treq_fetch_id = fetch_id_t'($urandom);

      // Fill, held stable until taken
      if (fill_if.valid && fill_hold == 0) begin
        fill_if.valid = 0;
      end
      if (!fill_if.valid && $urandom_range(0, 99) < 30) begin
        pc_t pc;
        logic [1:0] branches;
        pc = pc_pool[$urandom_range(0, 15)];
        branches = 2'($urandom_range(0, 3));
        fill_if.valid = 1;
        fill_if.set = pc[TcSetWidth:1];
        fill_if.tag = '0;
        fill_if.tag.valid = 1;
        fill_if.tag.thread = thread_t'($urandom_range(0, 1));
        fill_if.tag.pc_tag = tag_of(pc);
        fill_if.tag.ctx = ctx_pool[$urandom_range(0, 1)];
        fill_if.tag.branches = branches;
        fill_if.tag.dirs = 3'($urandom) & ((3'b1 << branches) - 3'b1);
        fill_if.tag.count = 5'($urandom_range(1, 16));
        fill_if.line = random_line(pc);
        fill_hold = 1;
      end

      line_if.lines_free = {2'($urandom_range(0, 2)), 2'($urandom_range(0, 2))};
      line_if.block_done = 2'($urandom_range(0, 3)) & {$urandom_range(0, 9) == 0, $urandom_range(0, 9) == 0};
      flush_if.valid = {$urandom_range(0, 49) == 0, $urandom_range(0, 49) == 0};
      flush_if.invalidate = $urandom_range(0, 299) == 0;
      resolve_if.early_valid = {$urandom_range(0, 29) == 0, $urandom_range(0, 29) == 0};
      resolve_if.early_res[0].mispredict = $urandom_range(0, 1);
      resolve_if.early_res[1].mispredict = $urandom_range(0, 1);
      tc_clock_extra = $urandom_range(0, 19) != 0;
      ctrl_if.fill_clock_en = $urandom_range(0, 19) != 0;
      ctrl_if.trace_en = $urandom_range(0, 49) != 0;

      @(posedge clk);
      if (fill_if.valid && fill_if.ready) fill_hold = 0;
      @(negedge clk);

      // Reset in mid-traffic, then traffic from the first cycle after it
      if (c == cycles / 2) begin
        rst_n = 0;
        repeat (3) @(negedge clk);
        rst_n = 1;
      end
    end
    idle_inputs();
    end_blocks();
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    int waited;
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int i = 0; i < 16; i++) begin
      pc_pool[i] = pc_t'({$urandom, $urandom}) & ~pc_t'(1);
      if (i % 2 == 1) pc_pool[i][TcSetWidth:1] = pc_pool[i-1][TcSetWidth:1];
    end
    ctx_pool[0] = '{virt: 1'b1, asid: 16'h0011};
    ctx_pool[1] = '{virt: 1'b0, asid: 16'h0000};
    idle_inputs();
    repeat (4) @(negedge clk);
    check_en = 1;
    rst_n = 1;

    // Access in the first cycle after reset
    treq_valid = 1;
    treq_thread = 0;
    treq_pc = pc_pool[0];
    @(posedge clk);
    if (!treq_ready[0]) fail("not ready in the first cycle after reset");
    @(negedge clk);
    treq_valid = 0;
    wait_cycles(2);

    case_ready_at_cap();
    case_block_outstanding();
    case_invalidate_read_claim();
    case_invalidate_read_write();
    case_resident_install();
    case_fill_disabled();
    case_fill_meets_lookup();
    case_plru();
    case_redirect_priority();
    case_flush_cycle_miss();
    case_throughput();
    case_reset_response();
    for (int run = 0; run < 3; run++) random_traffic(20000, seed * 16 + run);

    if (n_hits == 0 || n_fills == 0 || n_invalidates == 0 || n_fill_waits == 0 || n_bubbles == 0 ||
        n_multi == 0 || n_pair_redirects == 0 || n_due_taken == 0)
      fail($sformatf("random traffic left a case unvisited: hits %0d fills %0d invalidates %0d waits %0d redirect pairs %0d late repair requests %0d",
                     n_hits, n_fills, n_invalidates, n_fill_waits, n_pair_redirects, n_due_taken));
    $display("tb_dsc_tc: %0d lookups, %0d hits (%0d among several ways), %0d fills, %0d fill waits, %0d port bubbles, %0d invalidates, %0d redirect pairs, %0d late repair requests",
             n_lookups, n_hits, n_multi, n_fills, n_fill_waits, n_bubbles, n_invalidates, n_pair_redirects, n_due_taken);
    if (errors == 0) begin
      $display("PASS tb_dsc_tc");
      $finish;
    end else begin
      $display("FAIL tb_dsc_tc: %s", first_error);
      $fatal(1);
    end
  end

endmodule
