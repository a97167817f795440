// =============================================================================
// dsc_replay.sv : load poison bits, outcomes and resolution filter
// =============================================================================

module dsc_replay
  import dsc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    dsc_poison_if.replay  poison_if,
    dsc_resolve_if.replay resolve_if,
    dsc_flush_if.unit     flush_if,
    dsc_ctrl_if.unit      ctrl_if,
    dsc_event_if.replay   event_if,

    // Load outcome: lane k answers the load issued on LDk five cycles earlier
    input logic          [NumLoadPorts-1:0] ld_resp_valid,
    input load_outcome_e [NumLoadPorts-1:0] ld_resp,

    // Branch resolution, one lane per thread
    input logic     [NumThreads-1:0] res_valid,
    input resolve_t [NumThreads-1:0] res,

    // Poison bits acting this cycle, low in reset, for the engine's outputs
    output poison_t poison_clear,
    output poison_t poison_cancel
);

  // ===========================================================================
  // Bit pools
  // ===========================================================================

  // Each load port draws from its own eight bits; seven loads of a port can be pending
  localparam int PoolBits = PoisonWidth / NumLoadPorts;

  localparam int PoolIndexWidth = $clog2(PoolBits);

  typedef logic [PoolBits-1:0] pool_t;
  typedef logic [PoolIndexWidth-1:0] pool_index_t;

  function automatic pool_index_t lowest_free(pool_t free);
    lowest_free = '0;
    for (int i = PoolBits - 1; i >= 0; i--) begin
      if (free[i]) begin
        lowest_free = pool_index_t'(i);
      end
    end
  endfunction

  logic       [ PoisonWidth-1:0] busy_q;
  thread_t    [ PoisonWidth-1:0] bit_thread_q;
  age_t       [ PoisonWidth-1:0] bit_age_q;
  poison_t    [ PoisonWidth-1:0] bit_poison_q;
  logic       [NumLoadPorts-1:0] bit_ready_q;
  poison_id_t [NumLoadPorts-1:0] bit_id_q;

  assign poison_if.bit_ready = bit_ready_q;
  assign poison_if.bit_id    = bit_id_q;

  // ===========================================================================
  // Squash and cancel of loads holding a bit
  // ===========================================================================

  logic [PoisonWidth-1:0] squashed;
  logic [PoisonWidth-1:0] cancelled;

  always_comb begin
    for (int b = 0; b < PoisonWidth; b++) begin
      squashed[b] = busy_q[b] && flush_if.valid[bit_thread_q[b]]
          && (flush_if.all[bit_thread_q[b]]
          || age_at_or_younger(bit_age_q[b], flush_if.age[bit_thread_q[b]]));
      cancelled[b] = busy_q[b] && |(bit_poison_q[b] & poison_if.cancel);
    end
  end

  // ===========================================================================
  // Outcome pipeline
  // ===========================================================================

  typedef struct packed {
    logic       valid;
    poison_id_t bit_id;
  } stage_t;

  stage_t  [NumLoadPorts-1:0][LoadOutcomeLat-1:0] pipe_q;
  stage_t  [NumLoadPorts-1:0][LoadOutcomeLat-1:0] pipe_d;

  // Each stage also carries its load's thread and age, which equal the bit's
  // own registers while the stage is valid, because its bit stays busy and is
  // not taken again. The last stage's squash then needs no pick by bit, and
  // both threads' flushes are compared before its thread picks one.
  thread_t [NumLoadPorts-1:0][LoadOutcomeLat-1:0] pipe_thread_q;
  age_t    [NumLoadPorts-1:0][LoadOutcomeLat-1:0] pipe_age_q;
  logic    [NumLoadPorts-1:0][    NumThreads-1:0] last_flushed;
  logic    [NumLoadPorts-1:0]                     last_squashed;

  always_comb begin
    for (int port = 0; port < NumLoadPorts; port++) begin
      for (int t = 0; t < NumThreads; t++) begin
        last_flushed[port][t] = flush_if.valid[t] &&
            (flush_if.all[t] ||
             age_at_or_younger(pipe_age_q[port][LoadOutcomeLat-1], flush_if.age[t]));
      end
      last_squashed[port] = last_flushed[port][pipe_thread_q[port][LoadOutcomeLat-1]];
    end
  end

  // The last stage also keeps its bit one-hot, registered from the stage before, so that
  // neither the pick of a bit's cancel nor a decode of the bit waits in front of the outcome.
  // The outcome input only gates each port's live load at the end.
  poison_t [NumLoadPorts-1:0] last_bit_q;
  logic    [NumLoadPorts-1:0] last_live;
  logic    [NumLoadPorts-1:0] resp_hit;
  logic    [NumLoadPorts-1:0] resp_miss;
  logic    [NumLoadPorts-1:0] outcome_cancel;
  logic    [NumLoadPorts-1:0] outcome_miss;

  always_comb begin
    for (int port = 0; port < NumLoadPorts; port++) begin
      last_live[port] = pipe_q[port][LoadOutcomeLat-1].valid && !last_squashed[port]
          && !(|(last_bit_q[port] & cancelled));
      resp_hit[port] = ld_resp_valid[port] && ld_resp[port] == LoadHit;
      resp_miss[port] = ld_resp_valid[port] && ld_resp[port] == LoadMiss;
      outcome_cancel[port] = last_live[port] && !resp_hit[port];
      outcome_miss[port] = last_live[port] && resp_miss[port];
    end
  end

  // Bits resolved this cycle act in the next one
  poison_t resolved_d;
  poison_t hit_d;
  poison_t miss_d;
  poison_t resolved_q;
  poison_t hit_q;
  poison_t miss_q;

  always_comb begin
    resolved_d = '0;
    hit_d      = '0;
    miss_d     = '0;
    for (int port = 0; port < NumLoadPorts; port++) begin
      resolved_d = resolved_d | ({PoisonWidth{last_live[port]}} & last_bit_q[port]);
      hit_d = hit_d | ({PoisonWidth{last_live[port] && resp_hit[port]}} & last_bit_q[port]);
      miss_d = miss_d | ({PoisonWidth{outcome_miss[port]}} & last_bit_q[port]);
      pipe_d[port][0].valid = poison_if.load_select[port];
      pipe_d[port][0].bit_id = poison_if.bit_id[port];
      for (int stage = 1; stage < LoadOutcomeLat; stage++) begin
        pipe_d[port][stage] = pipe_q[port][stage-1];
        if (squashed[pipe_q[port][stage-1].bit_id] || cancelled[pipe_q[port][stage-1].bit_id]) begin
          pipe_d[port][stage].valid = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pipe_q     <= '0;
      last_bit_q <= '0;
      resolved_q <= '0;
      hit_q      <= '0;
      miss_q     <= '0;
    end else begin
      pipe_q     <= pipe_d;
      resolved_q <= resolved_d;
      hit_q      <= hit_d;
      miss_q     <= miss_d;
      for (int port = 0; port < NumLoadPorts; port++) begin
        last_bit_q[port] <= {PoisonWidth{pipe_d[port][LoadOutcomeLat-1].valid}}
            & (poison_t'(1) << pipe_d[port][LoadOutcomeLat-1].bit_id);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < NumLoadPorts; port++) begin
      pipe_thread_q[port][0] <= poison_if.load_thread[port];
      pipe_age_q[port][0]    <= poison_if.load_age[port];
      for (int stage = 1; stage < LoadOutcomeLat; stage++) begin
        pipe_thread_q[port][stage] <= pipe_thread_q[port][stage-1];
        pipe_age_q[port][stage]    <= pipe_age_q[port][stage-1];
      end
    end
  end

  // ===========================================================================
  // Allocation and release
  // ===========================================================================

  // A bit is freed when its outcome acts, or when its load is cancelled or squashed
  logic [PoisonWidth-1:0] busy_kept;

  assign busy_kept = busy_q & ~resolved_q & ~squashed & ~cancelled;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q <= '0;
    end else begin
      busy_q <= busy_kept;
      for (int port = 0; port < NumLoadPorts; port++) begin
        if (poison_if.load_select[port]) begin
          busy_q[poison_if.bit_id[port]] <= 1'b1;
        end
      end
    end
  end

  // Each pool's lowest free bit is picked a cycle ahead from the next busy
  // bits, which keeps the pick off the load select. The pick is made with and
  // without the bit taken now, and the select only chooses between the two.
  logic       [NumLoadPorts-1:0] ready_next;
  poison_id_t [NumLoadPorts-1:0] id_next;

  always_comb begin
    for (int port = 0; port < NumLoadPorts; port++) begin
      pool_t free_kept;
      pool_t free_taken;
      free_kept  = ~busy_kept[port*PoolBits+:PoolBits];
      free_taken = free_kept & ~(pool_t'(1) << bit_id_q[port][PoolIndexWidth-1:0]);
      if (poison_if.load_select[port]) begin
        ready_next[port] = |free_taken;
        id_next[port]    = poison_id_t'(port * PoolBits) | poison_id_t'(lowest_free(free_taken));
      end else begin
        ready_next[port] = |free_kept;
        id_next[port]    = poison_id_t'(port * PoolBits) | poison_id_t'(lowest_free(free_kept));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int port = 0; port < NumLoadPorts; port++) begin
        bit_ready_q[port] <= 1'b1;
        bit_id_q[port]    <= poison_id_t'(port * PoolBits);
      end
    end else begin
      bit_ready_q <= ready_next;
      bit_id_q    <= id_next;
    end
  end

  // Source poison of each load, so that a cancel finds the loads it drops
  always_ff @(posedge clk) begin
    for (int b = 0; b < PoisonWidth; b++) begin
      bit_poison_q[b] <= bit_poison_q[b] & ~poison_if.clear;
    end
    for (int port = 0; port < NumLoadPorts; port++) begin
      if (poison_if.load_select[port]) begin
        bit_thread_q[poison_if.bit_id[port]] <= poison_if.load_thread[port];
        bit_age_q[poison_if.bit_id[port]]    <= poison_if.load_age[port];
        bit_poison_q[poison_if.bit_id[port]] <= poison_if.load_poison[port] & ~poison_if.clear;
      end
    end
  end

  // ===========================================================================
  // Poison port
  // ===========================================================================

  // Whatever these three reach inside is cleared by rst_n first, so only the
  // engine's outputs take the reset gate
  assign poison_if.clear          = hit_q;
  assign poison_if.cancel         = resolved_q & ~hit_q;
  assign poison_if.miss           = miss_q;

  assign poison_if.clear_next     = hit_d;
  assign poison_if.outcome_bit    = last_bit_q;
  assign poison_if.outcome_cancel = outcome_cancel;
  assign poison_if.outcome_miss   = outcome_miss;

  assign poison_clear  = rst_n ? hit_q : '0;
  assign poison_cancel = rst_n ? resolved_q & ~hit_q : '0;

  // ===========================================================================
  // Replay count and demotion
  // ===========================================================================

  // Each thread's cancels are counted from the outcomes of the cycle before
  // the cancel, one a load port, so the throttle's adder starts at a register.
  // The bit's thread is the same in both cycles, because a bit stays busy
  // until its cancel has acted.
  logic [NumThreads-1:0][1:0] replays_d;
  logic [NumThreads-1:0][1:0] replays_q;
  logic [NumThreads-1:0][1:0] replays;

  always_comb begin
    replays_d = '0;
    for (int port = 0; port < NumLoadPorts; port++) begin
      if (outcome_cancel[port]) begin
        replays_d[pipe_thread_q[port][LoadOutcomeLat-1]] = replays_d[pipe_thread_q[port][LoadOutcomeLat-1]] + 2'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      replays_q <= '0;
    end else begin
      replays_q <= replays_d;
    end
  end

  assign replays          = rst_n ? replays_q : '0;
  assign event_if.replays = replays;

  dsc_replay_throttle u_throttle (
      .clk        (clk),
      .rst_n      (rst_n),
      .replays    (replays),
      .threshold  (ctrl_if.replay_threshold),
      .window     (ctrl_if.replay_window),
      .demote     (poison_if.demote),
      .demote_next(poison_if.demote_next)
  );

  // ===========================================================================
  // Resolution filter and capture
  // ===========================================================================

  // A resolution whose poison meets this cycle's cancel comes from a dropped
  // uop, and one at or after the age of this cycle's flush of its thread from
  // a squashed uop
  logic     [NumThreads-1:0] accept;
  logic     [NumThreads-1:0] res_valid_q;
  resolve_t [NumThreads-1:0] res_q;

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      accept[thread] = rst_n && res_valid[thread]
          && !(|(res[thread].poison & poison_if.cancel))
          && !(flush_if.valid[thread] && (flush_if.all[thread]
          || age_at_or_younger(res[thread].age, flush_if.age[thread])));
    end
  end

  assign resolve_if.early_valid = accept;
  assign resolve_if.early_res   = res;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      res_valid_q <= '0;
    end else begin
      res_valid_q <= accept;
    end
  end

  always_ff @(posedge clk) begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      if (accept[thread]) begin
        res_q[thread] <= res[thread];
      end
    end
  end

  assign resolve_if.valid = res_valid_q & {NumThreads{rst_n}};
  assign resolve_if.res   = res_q;

endmodule
