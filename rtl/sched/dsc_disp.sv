// =============================================================================
// dsc_disp.sv : dispatch into the ROB, scheduler banks and LSQ
// =============================================================================

module dsc_disp
  import dsc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    dsc_rename_if.disp   rename_if,
    dsc_rob_if.disp      rob_if,
    dsc_sched_if.disp    sched_if,
    dsc_wake_if.listen   wake_if,
    dsc_poison_if.listen poison_if,
    dsc_capture_if.disp  capture_if,
    dsc_avail_if.disp    avail_if,
    dsc_flush_if.unit    flush_if,

    // LSQ allocation and credit return
    output logic       [BundleWidth-1:0]      lsq_alloc_valid,
    output lsq_alloc_t [BundleWidth-1:0]      lsq_alloc,
    input  logic       [ NumThreads-1:0][1:0] lsq_load_credit_return,
    input  logic       [ NumThreads-1:0]      lsq_store_credit_return
);

  // ===========================================================================
  // Bundle
  // ===========================================================================

  thread_t                        thread;
  logic                           fire;
  logic    [BundleWidth-1:0]      lane_fire;
  logic    [BundleWidth-1:0][2:0] lane_rank;
  logic    [            2:0]      lane_count;

  // A flush of the bundle's thread squashes all of it, since it is younger than every uop held
  assign thread = rename_if.thread;
  assign fire   = rst_n && rename_if.valid && !flush_if.valid[thread];

  // The ranks leave out the flush, which drops the whole bundle, so that it stays off the
  // ROB ids and the LSQ allocation outputs
  always_comb begin
    lane_count = '0;
    for (int lane = 0; lane < BundleWidth; lane++) begin
      lane_fire[lane] = fire && rename_if.lane_valid[lane];
      lane_rank[lane] = lane_count;
      if (rename_if.lane_valid[lane]) begin
        lane_count = lane_count + 3'd1;
      end
    end
  end

  // ===========================================================================
  // Ages
  // ===========================================================================

  age_t [NumThreads-1:0] age_q;

  // A partial flush hands the squashed ages out again
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      age_q <= '0;
    end else begin
      for (int t = 0; t < NumThreads; t++) begin
        if (flush_if.valid[t] && !flush_if.all[t]) begin
          age_q[t] <= flush_if.age[t];
        end else if (fire && thread == thread_t'(t)) begin
          age_q[t] <= age_q[t] + age_t'(lane_count);
        end
      end
    end
  end

  // ===========================================================================
  // ROB rows
  // ===========================================================================

  logic    [   RobRows-1:0]                  row_free_q;
  thread_t [   RobRows-1:0]                  row_owner_q;
  logic    [NumThreads-1:0]                  tail_valid_q;
  logic    [NumThreads-1:0][RobRowWidth-1:0] tail_row_q;
  logic    [NumThreads-1:0][RobColWidth-1:0] tail_col_q;

  // First two rows of the shared pool, kept in flops. The pair of the next cycle is found
  // for each number of rows that this bundle takes, and the bundle only picks one, so the
  // pool search stays off the ROB ids and the LSQ allocation outputs.
  logic    [           1:0][RobRowWidth-1:0] pool_row;
  logic    [           2:0][            1:0][RobRowWidth-1:0] pool_next;
  logic    [           1:0]                  new_rows;

  function automatic logic [1:0][RobRowWidth-1:0] lowest_two(logic [RobRows-1:0] free);
    logic [1:0][RobRowWidth-1:0] pick;
    pick = '0;
    for (int rank = 0; rank < 2; rank++) begin
      for (int row = RobRows - 1; row >= 0; row--) begin
        if (free[row]) begin
          pick[rank] = RobRowWidth'(row);
        end
      end
      free[pick[rank]] = 1'b0;
    end
    return pick;
  endfunction

  always_comb begin
    logic [RobRows-1:0] rest;
    rest = row_free_q | rob_if.row_release;
    for (int taken = 0; taken <= 2; taken++) begin
      pool_next[taken] = lowest_two(rest);
      if (taken < 2) begin
        rest[pool_row[taken]] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pool_row[0] <= RobRowWidth'(0);
      pool_row[1] <= RobRowWidth'(1);
    end else begin
      pool_row <= pool_next[fire ? new_rows : 2'd0];
    end
  end

  // Lanes fill the tail row's free columns, then up to two new rows
  logic    [            2:0] tail_free;
  logic    [            2:0] spill;
  rob_id_t [BundleWidth-1:0] lane_rob_id;

  always_comb begin
    tail_free = tail_valid_q[thread] ? 3'd4 - 3'(tail_col_q[thread]) : 3'd0;
    spill     = (lane_count > tail_free) ? lane_count - tail_free : 3'd0;
    new_rows  = (spill == 3'd0) ? 2'd0 : (spill > 3'd4) ? 2'd2 : 2'd1;
    for (int lane = 0; lane < BundleWidth; lane++) begin
      logic [2:0] beyond;
      beyond = lane_rank[lane] - tail_free;
      if (lane_rank[lane] < tail_free) begin
        lane_rob_id[lane] = {
          tail_row_q[thread], tail_col_q[thread] + RobColWidth'(lane_rank[lane])
        };
      end else begin
        lane_rob_id[lane] = {pool_row[beyond[2]], beyond[RobColWidth-1:0]};
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      row_free_q   <= '1;
      row_owner_q  <= '0;
      tail_valid_q <= '0;
      tail_row_q   <= '0;
      tail_col_q   <= '0;
    end else begin
      row_free_q <= row_free_q | rob_if.row_release;

      if (fire) begin
        for (int pick = 0; pick < 2; pick++) begin
          if (2'(pick) < new_rows) begin
            row_free_q[pool_row[pick]]  <= 1'b0;
            row_owner_q[pool_row[pick]] <= thread;
          end
        end
        if (spill == 3'd0) begin
          tail_col_q[thread] <= tail_col_q[thread] + RobColWidth'(lane_count);
          if (3'(tail_col_q[thread]) + lane_count == 3'd4) begin
            tail_valid_q[thread] <= 1'b0;
          end
        end else begin
          tail_valid_q[thread] <= spill[1:0] != 2'd0;
          tail_row_q[thread]   <= pool_row[new_rows[1]];
          tail_col_q[thread]   <= spill[1:0];
        end
      end

      // A flushed thread starts its next bundle in a new row
      for (int t = 0; t < NumThreads; t++) begin
        if (flush_if.valid[t] || (tail_valid_q[t] && rob_if.row_release[tail_row_q[t]])) begin
          tail_valid_q[t] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    rob_if.valid         = fire;
    rob_if.thread        = thread;
    rob_if.lane_valid    = lane_fire;
    rob_if.new_row_valid = {fire && new_rows == 2'd2, fire && new_rows != 2'd0};
    rob_if.new_row       = pool_row;
    for (int lane = 0; lane < BundleWidth; lane++) begin
      rob_if.entry[lane].rob_id   = lane_rob_id[lane];
      rob_if.entry[lane].age      = age_q[thread] + age_t'(lane_rank[lane]);
      rob_if.entry[lane].pc       = rename_if.lane[lane].uop.pc;
      rob_if.entry[lane].rvc      = rename_if.lane[lane].uop.rvc;
      rob_if.entry[lane].fu       = rename_if.lane[lane].uop.fu;
      rob_if.entry[lane].op       = rename_if.lane[lane].uop.op;
      rob_if.entry[lane].dst      = rename_if.lane[lane].uop.dst;
      rob_if.entry[lane].dst_tag  = rename_if.lane[lane].dst_tag;
      rob_if.entry[lane].prev_tag = rename_if.lane[lane].prev_tag;
      rob_if.entry[lane].ckpt     = rename_if.lane[lane].ckpt;
      rob_if.entry[lane].trace    = rename_if.lane[lane].trace;
    end
  end

  // ===========================================================================
  // Bank steering
  // ===========================================================================

  // The bundle in R3 is steered from registered occupancy, with the bundle in D counted as
  // held, so that D only writes. The lanes of the bundle in D in banks 0 and 1 are kept
  // for that count.
  logic    [            1:0][               2:0] held_lanes_q;
  thread_t                                         held_thread_q;
  logic    [  BundleWidth-1:0][               1:0] lane_bank_q;

  logic [         1:0][BankIndexWidth:0]                     bank_used;
  logic [NumBanks-1:0][  NumThreads-1:0][BankIndexWidth-1:0] bank_room;
  logic [         1:0][  NumThreads-1:0][BankIndexWidth-1:0] steer_count;
  logic [         1:0][  NumThreads-1:0][BankIndexWidth-1:0] steer_room;

  // A thread can take what the other thread leaves, less that thread's unused share
  function automatic logic [BankIndexWidth-1:0] room_of(logic [BankIndexWidth-1:0] own,
                                                        logic [BankIndexWidth-1:0] other);
    logic [BankIndexWidth-1:0] kept;
    kept = (other > BankIndexWidth'(BankShare)) ? other : BankIndexWidth'(BankShare);
    return BankIndexWidth'(BankEntries) - own - kept;
  endfunction

  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      for (int t = 0; t < NumThreads; t++) begin
        bank_room[bank][t] = room_of(sched_if.count[bank][t], sched_if.count[bank][1-t]);
      end
    end
    for (int bank = 0; bank < 2; bank++) begin
      for (int t = 0; t < NumThreads; t++) begin
        steer_count[bank][t] = sched_if.count[bank][t]
            + ((held_thread_q == thread_t'(t)) ? BankIndexWidth'(held_lanes_q[bank]) : '0);
      end
      for (int t = 0; t < NumThreads; t++) begin
        steer_room[bank][t] = room_of(steer_count[bank][t], steer_count[bank][1-t]);
      end
      bank_used[bank] = (BankIndexWidth + 1)'(steer_count[bank][0])
          + (BankIndexWidth + 1)'(steer_count[bank][1]);
    end
  end

  typedef enum logic [1:0] {
    SteerAlu,
    SteerBank0,
    SteerBank1,
    SteerFixed
  } steer_e;

  logic   [BundleWidth-1:0]      lane_present;
  steer_e [BundleWidth-1:0]      steer;
  logic   [BundleWidth-1:0][1:0] lane_bank;
  logic   [            2:0]      alu_count;
  logic   [            2:0]      bank0_count;
  logic   [            2:0]      bank1_count;

  always_comb begin
    alu_count   = '0;
    bank0_count = '0;
    bank1_count = '0;
    for (int lane = 0; lane < BundleWidth; lane++) begin
      lane_present[lane] = rename_if.next_lane_valid[lane];
      case (rename_if.next_fu[lane])
        FuAlu:                             steer[lane] = SteerAlu;
        FuMul, FuDiv:                      steer[lane] = SteerBank0;
        FuBr, FuJal, FuJalr, FuCsr, FuSys: steer[lane] = SteerBank1;
        default:                           steer[lane] = SteerFixed;
      endcase
      if (lane_present[lane]) begin
        case (steer[lane])
          SteerAlu:   alu_count = alu_count + 3'd1;
          SteerBank0: bank0_count = bank0_count + 3'd1;
          SteerBank1: bank1_count = bank1_count + 3'd1;
          default:    ;
        endcase
      end
    end
  end

  // ALU uops to bank 0 so that both banks end as even as their room allows.
  // The terms from the counters are clamped first, to the range where a bundle of five
  // lanes can still change the result, so that only narrow sums wait on the bundle.
  localparam int BalanceLimit = 3 * BundleWidth;

  logic signed [5:0] used_skew;
  logic [NumThreads-1:0][2:0] room0;
  logic [NumThreads-1:0][2:0] room1;

  always_comb begin
    logic signed [7:0] skew;
    skew = $signed(8'(bank_used[1])) - $signed(8'(bank_used[0]));
    if (skew > 8'(BalanceLimit)) begin
      skew = 8'(BalanceLimit);
    end
    if (skew < -8'(BalanceLimit)) begin
      skew = -8'(BalanceLimit);
    end
    used_skew = 6'(skew);
    for (int t = 0; t < NumThreads; t++) begin
      room0[t] = (steer_room[0][t] > BankIndexWidth'(BundleWidth)) ? 3'(BundleWidth)
          : 3'(steer_room[0][t]);
      room1[t] = (steer_room[1][t] > BankIndexWidth'(BundleWidth)) ? 3'(BundleWidth)
          : 3'(steer_room[1][t]);
    end
  end

  // The split is worked out from the registered terms for each thread and every count of the
  // bundle's ALU, bank 0 and bank 1 lanes, and the bundle in R3 only picks one. The bundle
  // comes late in its cycle, and the arithmetic would not fit behind it.
  function automatic logic signed [5:0] split_of(logic [2:0] alu, logic [2:0] fixed0,
                                                 logic [2:0] fixed1, logic signed [5:0] skew,
                                                 logic [2:0] free0, logic [2:0] free1);
    logic signed [5:0] balance;
    logic signed [5:0] low;
    logic signed [5:0] high;
    logic signed [5:0] split;
    balance = (skew + $signed(6'(fixed1)) - $signed(6'(fixed0)) + $signed(6'(alu))) >>> 1;
    high = $signed(6'(free0)) - $signed(6'(fixed0));
    if (high > $signed(6'(alu))) begin
      high = 6'(alu);
    end
    low = $signed(6'(alu)) - ($signed(6'(free1)) - $signed(6'(fixed1)));
    if (low < 0) begin
      low = '0;
    end
    split = balance;
    if (split > high) begin
      split = high;
    end
    if (split < low) begin
      split = low;
    end
    return split;
  endfunction

  logic [NumThreads-1:0][BundleWidth:0][BundleWidth:0][BundleWidth:0][BundleWidth:0] split_table;
  logic [BundleWidth:0]                                              alu_onehot;
  logic [BundleWidth:0]                                              bank0_onehot;
  logic [BundleWidth:0]                                              bank1_onehot;
  logic [BundleWidth:0]                                              split_onehot;
  logic signed [5:0]                                                 alu_to_bank0;

  always_comb begin
    split_table = '0;
    for (int alu = 0; alu <= BundleWidth; alu++) begin
      for (int fixed0 = 0; fixed0 <= BundleWidth - alu; fixed0++) begin
        for (int fixed1 = 0; fixed1 <= BundleWidth - alu - fixed0; fixed1++) begin
          for (int t = 0; t < NumThreads; t++) begin
            for (int k = 0; k <= BundleWidth; k++) begin
              split_table[t][alu][fixed0][fixed1][k] = split_of(
                  3'(alu), 3'(fixed0), 3'(fixed1), used_skew, room0[t], room1[t]) == 6'(k);
            end
          end
        end
      end
    end
    for (int n = 0; n <= BundleWidth; n++) begin
      alu_onehot[n]   = alu_count == 3'(n);
      bank0_onehot[n] = bank0_count == 3'(n);
      bank1_onehot[n] = bank1_count == 3'(n);
    end
    split_onehot = '0;
    for (int alu = 0; alu <= BundleWidth; alu++) begin
      for (int fixed0 = 0; fixed0 <= BundleWidth; fixed0++) begin
        for (int fixed1 = 0; fixed1 <= BundleWidth; fixed1++) begin
          if (alu_onehot[alu] && bank0_onehot[fixed0] && bank1_onehot[fixed1]) begin
            split_onehot = split_onehot | split_table[rename_if.next_thread][alu][fixed0][fixed1];
          end
        end
      end
    end
    alu_to_bank0 = '0;
    for (int k = 0; k <= BundleWidth; k++) begin
      if (split_onehot[k]) begin
        alu_to_bank0 = 6'(k);
      end
    end
  end

  always_comb begin
    logic [2:0] alu_rank;
    alu_rank = '0;
    for (int lane = 0; lane < BundleWidth; lane++) begin
      case (rename_if.next_fu[lane])
        FuLoad, FuStore, FuAmo: lane_bank[lane] = 2'd2;
        FuFpu, FuFdiv:          lane_bank[lane] = 2'd3;
        default:                lane_bank[lane] = (steer[lane] == SteerBank0) ? 2'd0 : 2'd1;
      endcase
      if (steer[lane] == SteerAlu) begin
        lane_bank[lane] = ($signed({3'b000, alu_rank}) < alu_to_bank0) ? 2'd0 : 2'd1;
        if (lane_present[lane]) begin
          alu_rank = alu_rank + 3'd1;
        end
      end
    end
  end

  // The banks place the lanes among their free entries in the same cycle. Each bank works out
  // its places for every possible split of the ALU lanes early, and the split only picks one.
  logic [2:0] fixed0_count;
  logic [2:0] fixed1_count;

  always_comb begin
    fixed0_count = '0;
    fixed1_count = '0;
    for (int lane = 0; lane < BundleWidth; lane++) begin
      logic present;
      present = rename_if.next_valid && lane_present[lane];
      sched_if.next_alu[lane] = present && steer[lane] == SteerAlu;
      for (int bank = 0; bank < NumBanks; bank++) begin
        sched_if.next_fixed[bank][lane] = present && steer[lane] != SteerAlu
            && lane_bank[lane] == 2'(bank);
      end
      fixed0_count = fixed0_count + 3'(present && steer[lane] == SteerBank0);
      fixed1_count = fixed1_count + 3'(present && steer[lane] == SteerBank1);
    end
    sched_if.next_split = split_onehot;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_lanes_q <= '0;
    end else begin
      held_lanes_q[0] <= rename_if.next_valid ? fixed0_count + 3'(alu_to_bank0) : '0;
      held_lanes_q[1] <= rename_if.next_valid ? fixed1_count + alu_count - 3'(alu_to_bank0) : '0;
    end
  end

  always_ff @(posedge clk) begin
    held_thread_q <= rename_if.next_thread;
    lane_bank_q   <= lane_bank;
  end

  // ===========================================================================
  // Ready table
  // ===========================================================================

  ptag_ref_t [BundleWidth-1:0][NumSrcs-1:0] read_tag;
  logic      [BundleWidth-1:0][NumSrcs-1:0] read_ready;
  poison_t   [BundleWidth-1:0][NumSrcs-1:0] read_poison;
  logic      [BundleWidth-1:0]              busy_valid;
  logic      [BundleWidth-1:0]              lane_dst_valid;
  ptag_t     [BundleWidth-1:0]              busy_tag;

  always_comb begin
    for (int lane = 0; lane < BundleWidth; lane++) begin
      read_tag[lane] = rename_if.lane[lane].src_tag;
      lane_dst_valid[lane] = rename_if.lane_valid[lane] && rename_if.lane[lane].dst_tag.valid;
      busy_valid[lane] = fire && lane_dst_valid[lane];
      busy_tag[lane] = rename_if.lane[lane].dst_tag.tag;
    end
  end

  dsc_disp_ready u_ready (
      .clk           (clk),
      .rst_n         (rst_n),
      .read_tag      (read_tag),
      .read_ready    (read_ready),
      .read_poison   (read_poison),
      .read_open     (sched_if.src_open),
      .busy_valid    (busy_valid),
      .lane_dst_valid(lane_dst_valid),
      .busy_tag      (busy_tag),
      .wake_valid    (wake_if.valid),
      .wake_tag      (wake_if.tag),
      .wake_poison   (wake_if.poison),
      .clear         (poison_if.clear),
      .cancel        (poison_if.cancel)
  );

  // ===========================================================================
  // Scheduler writes
  // ===========================================================================

  always_comb begin
    for (int lane = 0; lane < BundleWidth; lane++) begin
      sched_if.valid[lane]                  = lane_fire[lane];
      sched_if.bank[lane]                   = lane_bank_q[lane];
      sched_if.entry[lane].payload          = '0;
      sched_if.entry[lane].payload.thread   = thread;
      sched_if.entry[lane].payload.rob_id   = lane_rob_id[lane];
      sched_if.entry[lane].payload.age      = age_q[thread] + age_t'(lane_rank[lane]);
      sched_if.entry[lane].payload.uop      = rename_if.lane[lane].uop;
      sched_if.entry[lane].payload.fetch_id = rename_if.lane[lane].fetch_id;
      sched_if.entry[lane].payload.src_tag  = rename_if.lane[lane].src_tag;
      sched_if.entry[lane].payload.dst_tag  = rename_if.lane[lane].dst_tag;
      sched_if.entry[lane].payload.ckpt     = rename_if.lane[lane].ckpt;
      sched_if.entry[lane].src_ready        = read_ready[lane];
      sched_if.entry[lane].src_poison       = read_poison[lane];
    end
  end

  // ===========================================================================
  // LSQ credits and allocation
  // ===========================================================================

  logic [NumThreads-1:0][CreditWidth-1:0] load_credits_q;
  logic [NumThreads-1:0][CreditWidth-1:0] store_credits_q;
  logic [           2:0]                  loads_used;
  logic [           2:0]                  stores_used;

  always_comb begin
    loads_used  = '0;
    stores_used = '0;
    for (int lane = 0; lane < BundleWidth; lane++) begin
      lsq_alloc_valid[lane]  = lane_fire[lane] && is_memory(rename_if.lane[lane].uop.fu);
      lsq_alloc[lane].thread = thread;
      lsq_alloc[lane].rob_id = lane_rob_id[lane];
      lsq_alloc[lane].age    = age_q[thread] + age_t'(lane_rank[lane]);
      lsq_alloc[lane].store  = rename_if.lane[lane].uop.fu != FuLoad;
      if (lsq_alloc_valid[lane]) begin
        if (rename_if.lane[lane].uop.fu == FuLoad) begin
          loads_used = loads_used + 3'd1;
        end else begin
          stores_used = stores_used + 3'd1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < NumThreads; t++) begin
        load_credits_q[t]  <= CreditWidth'(LoadCredits);
        store_credits_q[t] <= CreditWidth'(StoreCredits);
      end
    end else begin
      for (int t = 0; t < NumThreads; t++) begin
        load_credits_q[t] <= load_credits_q[t] + CreditWidth'(lsq_load_credit_return[t])
            - ((fire && thread == thread_t'(t)) ? CreditWidth'(loads_used) : '0);
        store_credits_q[t] <= store_credits_q[t] + CreditWidth'(lsq_store_credit_return[t])
            - ((fire && thread == thread_t'(t)) ? CreditWidth'(stores_used) : '0);
      end
    end
  end

  // ===========================================================================
  // Capture of decode-path uops
  // ===========================================================================

  always_comb begin
    capture_if.valid      = fire && !rename_if.trace;
    capture_if.thread     = thread;
    capture_if.ctx        = rename_if.ctx;
    capture_if.lane_valid = rename_if.trace ? '0 : lane_fire;
    for (int lane = 0; lane < BundleWidth; lane++) begin
      capture_if.lane[lane].uop         = rename_if.lane[lane].uop;
      capture_if.lane[lane].rob_id      = lane_rob_id[lane];
      capture_if.lane[lane].age         = age_q[thread] + age_t'(lane_rank[lane]);
      capture_if.lane[lane].fetch_id    = rename_if.lane[lane].fetch_id;
      capture_if.lane[lane].block_start = rename_if.block_start[lane];
      capture_if.lane[lane].block_end   = rename_if.block_end[lane];
    end
  end

  // ===========================================================================
  // Resources left
  // ===========================================================================

  always_comb begin
    logic [NumThreads-1:0][RobRows-1:0] owned;
    for (int t = 0; t < NumThreads; t++) begin
      for (int row = 0; row < RobRows; row++) begin
        owned[t][row] = !row_free_q[row] && row_owner_q[row] == thread_t'(t);
      end
      avail_if.rows_used[t] = RobRowWidth'($countones(owned[t]));
    end
    avail_if.rows_free = RobRowWidth'($countones(row_free_q));
    for (int t = 0; t < NumThreads; t++) begin
      avail_if.tail_slots[t] = tail_valid_q[t] ? 3'd4 - 3'(tail_col_q[t]) : 3'd0;
      avail_if.sched_used[t] = 7'(sched_if.count[0][t]) + 7'(sched_if.count[1][t])
          + 7'(sched_if.count[2][t]) + 7'(sched_if.count[3][t]);
    end
    avail_if.bank_free     = bank_room;
    avail_if.load_credits  = load_credits_q;
    avail_if.store_credits = store_credits_q;
  end

endmodule
