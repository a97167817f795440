// =============================================================================
// dsc_tsel_reserve.sv : resource reservation for thread select
// =============================================================================

module dsc_tsel_reserve
  import dsc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Candidate bundle of each thread, and the needs of its first k+1 lanes
    input bundle_need_t [NumThreads-1:0] cand_need,
    input bundle_need_t [NumThreads-1:0][BundleWidth-1:0] cand_prefix,
    input logic [NumThreads-1:0][2:0] cand_count,

    // Bundle selected this cycle, entering R1 next cycle
    input logic    select_valid,
    input thread_t select_thread,

    dsc_avail_if.tsel avail_if,
    dsc_ctrl_if.unit  ctrl_if,

    output logic [NumThreads-1:0]      fits,
    output logic [NumThreads-1:0][7:0] occupancy
);

  // Bundles in R1, R2, R3 and D are not yet counted by the resource owners
  localparam int InFlightStages = 4;

  typedef logic [7:0] amount_t;

  typedef struct packed {
    thread_t      thread;
    bundle_need_t need;
  } flight_t;

  function automatic amount_t rows_for(amount_t uops, logic [RobColWidth:0] tail_slots);
    amount_t beyond;
    beyond = uops - amount_t'(tail_slots);
    return (uops > amount_t'(tail_slots)) ? ((beyond + 8'd3) >> 2) : '0;
  endfunction

  // ===========================================================================
  // Bundles in flight
  // ===========================================================================

  logic    [InFlightStages-1:0] stage_valid;
  flight_t                      stage       [InFlightStages];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[InFlightStages-2:0], select_valid};
    end
  end

  always_ff @(posedge clk) begin
    stage[0].thread <= select_thread;
    stage[0].need   <= cand_need[select_thread];
    for (int s = 1; s < InFlightStages; s++) begin
      stage[s] <= stage[s-1];
    end
  end

  // Sums per thread, kept in registers: a bundle is added as it enters R1 and
  // taken off as it leaves D. Tags are popped in R1, so only the bundle in R1
  // counts for them.
  amount_t [NumThreads-1:0] fly_uops;
  amount_t [NumThreads-1:0] fly_int;
  amount_t [NumThreads-1:0] fly_fp;
  amount_t [NumThreads-1:0] fly_muldiv;
  amount_t [NumThreads-1:0] fly_control;
  amount_t [NumThreads-1:0] fly_alu;
  amount_t [NumThreads-1:0] fly_memory;
  amount_t [NumThreads-1:0] fly_fpu;
  amount_t [NumThreads-1:0] fly_loads;
  amount_t [NumThreads-1:0] fly_stores;

  bundle_need_t enter_need;
  bundle_need_t leave_need;

  assign enter_need = cand_need[select_thread];
  assign leave_need = stage[InFlightStages-1].need;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fly_uops    <= '0;
      fly_int     <= '0;
      fly_fp      <= '0;
      fly_muldiv  <= '0;
      fly_control <= '0;
      fly_alu     <= '0;
      fly_memory  <= '0;
      fly_fpu     <= '0;
      fly_loads   <= '0;
      fly_stores  <= '0;
    end else begin
      for (int t = 0; t < NumThreads; t++) begin
        bundle_need_t enter;
        // Tags leave the count from R1, so the record leaving D brings none
        // verilator lint_off UNUSEDSIGNAL
        bundle_need_t leave;
        // verilator lint_on UNUSEDSIGNAL
        enter = (select_valid && (select_thread == thread_t'(t))) ? enter_need : '0;
        leave = (stage_valid[InFlightStages-1] && (stage[InFlightStages-1].thread == thread_t'(t)))
            ? leave_need : '0;
        fly_uops[t]    <= fly_uops[t] + amount_t'(enter.uops) - amount_t'(leave.uops);
        fly_muldiv[t]  <= fly_muldiv[t] + amount_t'(enter.muldiv) - amount_t'(leave.muldiv);
        fly_control[t] <= fly_control[t] + amount_t'(enter.control) - amount_t'(leave.control);
        fly_alu[t]     <= fly_alu[t] + amount_t'(enter.alu) - amount_t'(leave.alu);
        fly_memory[t]  <= fly_memory[t] + amount_t'(enter.memory) - amount_t'(leave.memory);
        fly_fpu[t]     <= fly_fpu[t] + amount_t'(enter.fpu) - amount_t'(leave.fpu);
        fly_loads[t]   <= fly_loads[t] + amount_t'(enter.loads) - amount_t'(leave.loads);
        fly_stores[t]  <= fly_stores[t] + amount_t'(enter.stores) - amount_t'(leave.stores);
        fly_int[t]     <= amount_t'(enter.int_dsts);
        fly_fp[t]      <= amount_t'(enter.fp_dsts);
      end
    end
  end

  // ===========================================================================
  // Checks per thread
  // ===========================================================================

  // Bank entries a thread may take are shared with the other thread's bundles in
  // flight, and integer ALU uops may land in bank 0 or 1, so both count against
  // either bank. What is left for the candidate is worked out from registered
  // counts first, and every bundle size is checked against it at once, so that
  // only small compares follow the window and the size it settles on.
  typedef logic signed [9:0] budget_t;

  function automatic budget_t remaining(amount_t total, amount_t used);
    return budget_t'({2'b0, total}) - budget_t'({2'b0, used});
  endfunction

  function automatic logic fits_budget(logic [2:0] need, budget_t budget);
    return !budget[9] && (budget_t'({7'b0, need}) <= budget);
  endfunction

  for (genvar t = 0; t < NumThreads; t++) begin : g_check
    localparam int Other = NumThreads - 1 - t;

    amount_t                   rows_other;
    budget_t                   int_left;
    budget_t                   fp_left;
    budget_t                   bank0_left;
    budget_t                   bank1_left;
    budget_t                   pair_left;
    budget_t                   memory_left;
    budget_t                   fpu_left;
    budget_t                   loads_left;
    budget_t                   stores_left;
    logic    [BundleWidth-1:0] fits_size;

    assign rows_other = rows_for(fly_uops[Other], avail_if.tail_slots[Other]);
    assign int_left = remaining(amount_t'(avail_if.int_free[t]), fly_int[t]);
    assign fp_left = remaining(amount_t'(avail_if.fp_free[t]), fly_fp[t]);
    assign bank0_left = remaining(
        amount_t'(avail_if.bank_free[0][t]),
        fly_muldiv[t] + fly_alu[t] + fly_muldiv[Other] + fly_alu[Other]
    );
    assign bank1_left = remaining(
        amount_t'(avail_if.bank_free[1][t]),
        fly_control[t] + fly_alu[t] + fly_control[Other] + fly_alu[Other]
    );
    assign pair_left = remaining(
        amount_t'(avail_if.bank_free[0][t]) + amount_t'(avail_if.bank_free[1][t]),
        fly_muldiv[t] + fly_control[t] + fly_alu[t]
                            + fly_muldiv[Other] + fly_control[Other] + fly_alu[Other]
    );
    assign memory_left = remaining(
        amount_t'(avail_if.bank_free[2][t]), fly_memory[t] + fly_memory[Other]
    );
    assign fpu_left = remaining(amount_t'(avail_if.bank_free[3][t]), fly_fpu[t] + fly_fpu[Other]);
    assign loads_left = remaining(amount_t'(avail_if.load_credits[t]), fly_loads[t]);
    assign stores_left = remaining(amount_t'(avail_if.store_credits[t]), fly_stores[t]);

    for (genvar k = 0; k < BundleWidth; k++) begin : g_size
      amount_t uops;
      amount_t rows_own;
      logic    rob_ok;
      logic    sched_ok;
      logic [8:0] room;
      logic [2:0] pair_need;

      // A bundle of k+1 lanes holds k+1 uops, so ROB rows and scheduler entries
      // do not wait for the window
      assign uops = fly_uops[t] + amount_t'(k + 1);
      assign rows_own = rows_for(uops, avail_if.tail_slots[t]);
      assign rob_ok = (amount_t'(avail_if.rows_used[t]) + rows_own <= amount_t'(ctrl_if.rob_cap[t]))
          && (rows_own + rows_other <= amount_t'(avail_if.rows_free));
      assign sched_ok = (amount_t'(avail_if.sched_used[t]) + uops <= amount_t'(ctrl_if.sched_cap[t]));
      assign room[0] = fits_budget(cand_prefix[t][k].int_dsts, int_left);
      assign room[1] = fits_budget(cand_prefix[t][k].fp_dsts, fp_left);
      assign room[2] = fits_budget(cand_prefix[t][k].muldiv, bank0_left);
      assign room[3] = fits_budget(cand_prefix[t][k].control, bank1_left);
      assign room[4] = fits_budget(pair_need, pair_left);
      assign room[5] = fits_budget(cand_prefix[t][k].memory, memory_left);
      assign room[6] = fits_budget(cand_prefix[t][k].fpu, fpu_left);
      assign room[7] = fits_budget(cand_prefix[t][k].loads, loads_left);
      assign room[8] = fits_budget(cand_prefix[t][k].stores, stores_left);
      assign pair_need = cand_prefix[t][k].muldiv + cand_prefix[t][k].control
          + cand_prefix[t][k].alu;

      assign fits_size[k] = rob_ok && sched_ok && (room == '1);
    end

    assign fits[t] = (cand_count[t] != '0) && fits_size[cand_count[t]-3'd1];
    assign occupancy[t] = amount_t'(avail_if.sched_used[t]) + fly_uops[t];
  end

endmodule
