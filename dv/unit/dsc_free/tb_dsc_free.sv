// =============================================================================
// tb_dsc_free.sv : free lists against a FIFO model with the tag partition
// =============================================================================

module tb_dsc_free;
  import dsc_pkg::*;
  import dsc_tb_pkg::*;

  // ===========================================================================
  // Clock, reset and the unit
  // ===========================================================================

  localparam int WatchdogCycles = 100000;

  logic clk = 1'b0;
  logic rst_n;

  always #5 clk = ~clk;

  dsc_alloc_if alloc ();
  dsc_release_if releases ();
  dsc_head_if heads ();
  dsc_flush_if flush ();
  dsc_avail_if avail ();

  dsc_free dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .alloc   (alloc),
      .releases(releases),
      .heads   (heads),
      .flush   (flush),
      .avail   (avail)
  );

  // ===========================================================================
  // Random numbers and failures
  // ===========================================================================


  string test_name = "dsc_free";
  int errors = 0;

  function automatic void fail(string reason);
    if (errors == 0) begin
      $display("FAIL %s: %s", test_name, reason);
    end
    errors++;
  endfunction

  // ===========================================================================
  // Model: per thread and class, the free FIFO, the allocations not yet
  // committed with their registers, and both maps
  // ===========================================================================

  localparam int Share[2] = '{IntPregsPerThr, FpPregsPerThr};
  localparam int Regs[2] = '{31, 32};

  typedef struct packed {
    logic [5:0] reg_index;
    preg_idx_t  tag;
  } allocation_t;

  preg_idx_t   free_fifo [NumThreads][2] [ $];
  allocation_t allocated [NumThreads][2] [ $];
  preg_idx_t   arch_map  [NumThreads][2] [32];
  preg_idx_t   spec_map  [NumThreads][2] [32];
  int          commit_ptr[NumThreads][2];

  function automatic void model_reset();
    for (int t = 0; t < NumThreads; t++) begin
      for (int c = 0; c < 2; c++) begin
        int base;
        base = t * Share[c];
        free_fifo[t][c].delete();
        allocated[t][c].delete();
        for (int r = 0; r < Regs[c]; r++) begin
          arch_map[t][c][r] = preg_idx_t'(base + r);
          spec_map[t][c][r] = preg_idx_t'(base + r);
        end
        for (int i = Regs[c]; i < Share[c]; i++) begin
          free_fifo[t][c].push_back(preg_idx_t'(base + i));
        end
        commit_ptr[t][c] = 0;
      end
    end
  endfunction

  function automatic int alloc_ptr(int t, int c);
    return (commit_ptr[t][c] + allocated[t][c].size()) % Share[c];
  endfunction

  // Every tag is exactly one of free, mapped or awaiting release
  function automatic void check_partition();
    for (int t = 0; t < NumThreads; t++) begin
      for (int c = 0; c < 2; c++) begin
        byte is_free  [int];
        byte is_mapped[int];
        byte is_held  [int];
        int  base;
        base = t * Share[c];
        for (int i = 0; i < free_fifo[t][c].size(); i++) begin
          is_free[int'(free_fifo[t][c][i])] += 8'd1;
        end
        for (int r = 0; r < Regs[c]; r++) begin
          is_mapped[int'(spec_map[t][c][r])] += 8'd1;
          is_held[int'(arch_map[t][c][r])] += 8'd1;
        end
        for (int i = 0; i < allocated[t][c].size(); i++) begin
          is_held[int'(allocated[t][c][i].tag)] += 8'd1;
        end
        for (int i = base; i < base + Share[c]; i++) begin
          int f;
          int m;
          int w;
          f = is_free.exists(i) ? int'(is_free[i]) : 0;
          m = is_mapped.exists(i) ? int'(is_mapped[i]) : 0;
          w = (is_held.exists(i) && m == 0) ? int'(is_held[i]) : 0;
          if (f + m + w != 1 || (m == 1 && !is_held.exists(i))) begin
            fail($sformatf(
                 "cycle %0d thread %0d class %0d tag %0d: free %0d mapped %0d awaiting %0d",
                 cycle,
                 t,
                 c,
                 i,
                 f,
                 m,
                 w
                 ));
          end
        end
      end
    end
  endfunction

  // ===========================================================================
  // Traffic
  // ===========================================================================

  int cycle = 0;
  bit running = 1'b0;
  int reset_left = 0;
  bit after_reset = 1'b0;
  bit in_reset;

  int pop_percent = 70;
  int release_percent = 60;
  int flush_per_mille = 5;
  int restore_per_mille = 10;
  bit full_rate = 1'b0;
  longint pops = 0;
  longint pushes = 0;
  int full_rate_cycles = 0;

  int pop_thread;
  int pop_count[2];
  int release_thread;
  int release_count[2];
  int flush_thread;
  int restore_thread;
  int restore_back[2];
  int repair_back[NumThreads][2];
  longint repair_restores = 0;

  function automatic void drive_idle();
    alloc.pop            = 1'b0;
    alloc.thread         = '0;
    alloc.int_count      = '0;
    alloc.fp_count       = '0;
    releases.valid       = 1'b0;
    releases.thread      = '0;
    releases.int_valid   = '0;
    releases.int_tag     = '0;
    releases.fp_valid    = '0;
    releases.fp_tag      = '0;
    releases.int_commits = '0;
    releases.fp_commits  = '0;
    heads.restore        = '0;
    heads.restore_head   = '0;
    heads.repair_head    = '0;
    flush.valid          = '0;
    flush.all            = '0;
    flush.age            = '0;
    flush.invalidate     = 1'b0;
    flush.arch_map       = '0;
  endfunction

  // Inputs of this cycle; the model follows after the outputs are checked
  function automatic void cycle_inputs();
    drive_idle();
    pop_thread     = -1;
    release_thread = -1;
    flush_thread   = -1;
    restore_thread = -1;
    pop_count      = '{0, 0};
    release_count  = '{0, 0};
    restore_back   = '{0, 0};

    // Pops, never more than the model holds free
    if (after_reset || chance(pop_percent) || full_rate) begin
      pop_thread = rnd_range(0, NumThreads - 1);
      for (int c = 0; c < 2; c++) begin
        int limit;
        limit = free_fifo[pop_thread][c].size();
        limit = limit > BundleWidth ? BundleWidth : limit;
        pop_count[c] = full_rate ? limit : rnd_range(after_reset ? 1 : 0, limit);
      end
      alloc.pop       = 1'b1;
      alloc.thread    = thread_t'(pop_thread);
      alloc.int_count = 3'(pop_count[0]);
      alloc.fp_count  = 3'(pop_count[1]);
    end

    // Releases of one thread, on lanes spread over the commit group
    if (!in_reset && (chance(release_percent) || full_rate)) begin
      release_thread = full_rate ? 1 - pop_thread : rnd_range(0, NumThreads - 1);
      if (release_thread < 0) begin
        release_thread = 0;
      end
      for (int c = 0; c < 2; c++) begin
        int limit;
        limit = allocated[release_thread][c].size();
        limit = limit > CommitWidth ? CommitWidth : limit;
        release_count[c] = full_rate ? limit : rnd_range(0, limit);
      end
      releases.valid  = 1'b1;
      releases.thread = thread_t'(release_thread);
    end

    // Full flush of one thread, also in a cycle that commits for it
    if (!in_reset && int'(rnd() % 1000) < flush_per_mille) begin
      flush_thread = rnd_range(0, NumThreads - 1);
      flush.valid[flush_thread] = 1'b1;
      flush.all[flush_thread] = 1'b1;
    end else if (!in_reset && int'(rnd() % 1000) < flush_per_mille) begin
      // A partial flush of a thread that pops nothing leaves its lists alone
      int partial_thread;
      partial_thread = (pop_thread >= 0) ? (1 - pop_thread) : rnd_range(0, NumThreads - 1);
      flush.valid[partial_thread] = 1'b1;
      flush.age[partial_thread]   = age_t'(rnd());
    end

    // Allocation head moved back over some of the newest allocations
    if (!in_reset && int'(rnd() % 1000) < restore_per_mille) begin
      restore_thread = rnd_range(0, NumThreads - 1);
      if (restore_thread == flush_thread) begin
        restore_thread = -1;
      end else begin
        heads.restore[restore_thread] = 1'b1;
        for (int c = 0; c < 2; c++) begin
          int ptr;
          // Never back over allocations that commit in this cycle
          restore_back[c] = rnd_range(
              0,
              allocated[restore_thread][c].size() -
                                      (restore_thread == release_thread ? release_count[c] : 0)
          );
          ptr = (alloc_ptr(restore_thread, c) + Share[c] - restore_back[c]) % Share[c];
          if (c == 0) begin
            heads.restore_head[restore_thread].int_ptr = 8'(ptr);
          end else begin
            heads.restore_head[restore_thread].fp_ptr = 8'(ptr);
          end
        end
      end
    end

    // Repair heads over the allocations not yet committed, most of them those
    // of the restore of this cycle
    for (int t = 0; t < NumThreads; t++) begin
      if (t == restore_thread && chance(80)) begin
        heads.repair_head[t] = heads.restore_head[t];
        repair_back[t] = restore_back;
        repair_restores++;
      end else begin
        for (int c = 0; c < 2; c++) begin
          int ptr;
          repair_back[t][c] = rnd_range(0, allocated[t][c].size());
          ptr = (alloc_ptr(t, c) + Share[c] - repair_back[t][c]) % Share[c];
          if (c == 0) begin
            heads.repair_head[t].int_ptr = 8'(ptr);
          end else begin
            heads.repair_head[t].fp_ptr = 8'(ptr);
          end
        end
      end
    end
  endfunction

  function automatic void check_outputs();
    for (int t = 0; t < NumThreads; t++) begin
      // Free tags once the repair heads are restored
      if (int'(avail.int_free_repair[t]) != free_fifo[t][0].size() + repair_back[t][0] ||
          int'(avail.fp_free_repair[t]) != free_fifo[t][1].size() + repair_back[t][1]) begin
        fail($sformatf(
             "cycle %0d thread %0d free after the repair %0d/%0d, model %0d/%0d",
             cycle,
             t,
             avail.int_free_repair[t],
             avail.fp_free_repair[t],
             free_fifo[t][0].size() + repair_back[t][0],
             free_fifo[t][1].size() + repair_back[t][1]
             ));
      end
      if (avail.int_free[t] != 8'(free_fifo[t][0].size()) ||
          avail.fp_free[t] != 8'(free_fifo[t][1].size())) begin
        fail($sformatf(
             "cycle %0d thread %0d free %0d/%0d, model %0d/%0d",
             cycle,
             t,
             avail.int_free[t],
             avail.fp_free[t],
             free_fifo[t][0].size(),
             free_fifo[t][1].size()
             ));
      end
      if (int'(heads.head[t].int_ptr) != alloc_ptr(
              t, 0
          ) || int'(heads.head[t].fp_ptr) != alloc_ptr(
              t, 1
          )) begin
        fail($sformatf(
             "cycle %0d thread %0d heads %0d/%0d, model %0d/%0d",
             cycle,
             t,
             heads.head[t].int_ptr,
             heads.head[t].fp_ptr,
             alloc_ptr(
                 t, 0
             ),
             alloc_ptr(
                 t, 1
             )
             ));
      end
      for (int i = 0; i < BundleWidth; i++) begin
        if (i < free_fifo[t][0].size() && alloc.int_tag[t][i] !=
            '{fp: 1'b0, idx: free_fifo[t][0][i]}
            ) begin
          fail($sformatf(
               "cycle %0d thread %0d integer head tag %0d is %0h, model %0h",
               cycle,
               t,
               i,
               alloc.int_tag[t][i],
               free_fifo[t][0][i]
               ));
        end
        if (i < free_fifo[t][1].size() && alloc.fp_tag[t][i] !=
            '{fp: 1'b1, idx: free_fifo[t][1][i]}
            ) begin
          fail($sformatf(
               "cycle %0d thread %0d FP head tag %0d is %0h, model %0h",
               cycle,
               t,
               i,
               alloc.fp_tag[t][i],
               free_fifo[t][1][i]
               ));
        end
      end
    end
  endfunction

  // Model step in the order the unit applies them at the edge
  function automatic void cycle_model();
    if (full_rate && pop_count[0] == BundleWidth && pop_count[1] == BundleWidth &&
        release_count[0] == CommitWidth && release_count[1] == CommitWidth) begin
      full_rate_cycles++;
    end

    // Releases: oldest allocations commit, the previous mappings go free
    if (release_thread >= 0) begin
      int lane[2];
      lane = '{0, 0};
      for (int c = 0; c < 2; c++) begin
        for (int k = 0; k < release_count[c]; k++) begin
          allocation_t a;
          preg_idx_t   previous;
          a = allocated[release_thread][c].pop_front();
          previous = arch_map[release_thread][c][a.reg_index];
          arch_map[release_thread][c][a.reg_index] = a.tag;
          commit_ptr[release_thread][c] = (commit_ptr[release_thread][c] + 1) % Share[c];
          // Lanes left empty at random, as a commit group with other classes
          while (lane[c] < CommitWidth - (release_count[c] - k) && chance(
              30
          )) begin
            lane[c]++;
          end
          if (c == 0) begin
            releases.int_valid[lane[c]] = 1'b1;
            releases.int_tag[lane[c]]   = '{fp: 1'b0, idx: previous};
          end else begin
            releases.fp_valid[lane[c]] = 1'b1;
            releases.fp_tag[lane[c]]   = '{fp: 1'b1, idx: previous};
          end
          lane[c]++;
          pushes++;
        end
      end
      releases.int_commits = 3'(release_count[0]);
      releases.fp_commits  = 3'(release_count[1]);
    end
  endfunction

  // Pops, flush and restore change the model after the edge's inputs are set
  function automatic void model_after();
    for (int c = 0; c < 2; c++) begin
      if (pop_thread >= 0 && pop_thread != flush_thread && pop_thread != restore_thread) begin
        for (int k = 0; k < pop_count[c]; k++) begin
          allocation_t a;
          a.tag                                = free_fifo[pop_thread][c].pop_front();
          a.reg_index                          = 6'(rnd_range(0, Regs[c] - 1));
          spec_map[pop_thread][c][a.reg_index] = a.tag;
          allocated[pop_thread][c].push_back(a);
          pops++;
        end
      end
    end
    if (flush_thread >= 0) begin
      for (int c = 0; c < 2; c++) begin
        while (allocated[flush_thread][c].size() > 0) begin
          free_fifo[flush_thread][c].push_front(allocated[flush_thread][c].pop_back().tag);
        end
        for (int r = 0; r < Regs[c]; r++) begin
          spec_map[flush_thread][c][r] = arch_map[flush_thread][c][r];
        end
      end
    end
    if (restore_thread >= 0) begin
      for (int c = 0; c < 2; c++) begin
        for (int k = 0; k < restore_back[c]; k++) begin
          free_fifo[restore_thread][c].push_front(allocated[restore_thread][c].pop_back().tag);
        end

        // The map as it stood before those allocations
        for (int r = 0; r < Regs[c]; r++) begin
          spec_map[restore_thread][c][r] = arch_map[restore_thread][c][r];
        end
        for (int i = 0; i < allocated[restore_thread][c].size(); i++) begin
          spec_map[restore_thread][c][allocated[restore_thread][c][i].reg_index] =
              allocated[restore_thread][c][i].tag;
        end
      end
    end

    // Released tags join the tail at the edge
    if (release_thread >= 0) begin
      for (int i = 0; i < CommitWidth; i++) begin
        if (releases.int_valid[i]) begin
          free_fifo[release_thread][0].push_back(releases.int_tag[i].idx);
        end
        if (releases.fp_valid[i]) begin
          free_fifo[release_thread][1].push_back(releases.fp_tag[i].idx);
        end
      end
    end
    check_partition();
  endfunction

  always @(negedge clk) begin
    if (running) begin
      in_reset = reset_left > 0;
      if (in_reset) begin
        reset_left--;
        after_reset = 1'b1;
      end else if (after_reset) begin
        model_reset();
      end
      rst_n = !in_reset;
      cycle_inputs();
      cycle_model();
      #1;
      if (!in_reset) begin
        check_outputs();
        model_after();
      end
      if (!in_reset && after_reset) begin
        after_reset = 1'b0;
        if (!alloc.pop || (pop_count[0] + pop_count[1]) == 0) begin
          fail("no pop in the first cycle after reset");
        end
      end
      cycle++;
    end
  end

  task automatic apply_reset(int length);
    reset_left = length;
    do begin
      @(posedge clk);
    end while (reset_left != 0 || after_reset);
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    rng_seed(32'h2545f491 ^ 32'(seed));
    rst_n = 1'b0;
    drive_idle();
    model_reset();
    running = 1'b1;
    apply_reset(2);

    repeat (3000) @(posedge clk);

    // Six pops and six pushes of each class a cycle
    full_rate = 1'b1;
    flush_per_mille = 0;
    restore_per_mille = 0;
    repeat (400) @(posedge clk);
    full_rate = 1'b0;
    if (full_rate_cycles < 100) begin
      fail($sformatf("only %0d cycles at six pops and six pushes per class", full_rate_cycles));
    end

    // Frequent flushes and restores
    flush_per_mille   = 80;
    restore_per_mille = 80;
    repeat (2000) @(posedge clk);
    flush_per_mille   = 5;
    restore_per_mille = 10;

    // Reset in mid-traffic, an access in the first cycle after it
    apply_reset(1);
    repeat (2000) @(posedge clk);
    apply_reset(3);
    repeat (500) @(posedge clk);

    if (repair_restores == 0) begin
      fail("no restore of the repair heads");
    end

    if (errors == 0) begin
      $display("PASS %s (seed %0d, %0d pops, %0d pushes, %0d full-rate cycles)", test_name, seed,
               pops, pushes, full_rate_cycles);
      $finish;
    end else begin
      $fatal(1, "%0d errors", errors);
    end
  end

  initial begin
    #(WatchdogCycles * 10);
    $display("FAIL %s: watchdog after %0d cycles", test_name, WatchdogCycles);
    $fatal(1, "watchdog");
  end

endmodule
