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
  logic                           live;
  logic                           fire;
  logic    [BundleWidth-1:0]      lane_fire;
  logic    [BundleWidth-1:0][2:0] lane_rank;
  logic    [            2:0]      lane_count;

  // Rename decodes the steering classes of the bundle in R3 into its own registers
  steer_t                   steer;
  logic   [BundleWidth-1:0] next_present;

  always_comb begin
    steer = rename_if.next_steer;
    for (int lane = 0; lane < BundleWidth; lane++) begin
      next_present[lane] = steer.alu[lane] || steer.fixed[0][lane] || steer.fixed[1][lane]
          || steer.fixed[2][lane] || steer.fixed[3][lane];
    end
  end

  // The bundle in D is the one announced in R3 a cycle before, so its thread and lanes are
  // taken from flops of that announcement, which keeps the thread's fan-out off the paths
  // from the ports
  thread_t                  held_thread_q;
  logic   [BundleWidth-1:0] held_present_q;

  always_ff @(posedge clk) begin
    held_thread_q  <= rename_if.next_thread;
    held_present_q <= next_present;
  end

  // A flush of the bundle's thread squashes all of it, since it is younger than every uop held
  assign thread = held_thread_q;
  assign live   = rename_if.valid && !flush_if.valid[thread];
  assign fire   = rst_n && live;

  // Rename packs a bundle's lanes from lane 0, so the rank of a valid lane is its index and
  // no count of the lanes below reaches the ROB ids, the ages or the LSQ allocation outputs
  always_comb begin
    lane_count = '0;
    for (int lane = 0; lane < BundleWidth; lane++) begin
      lane_fire[lane] = fire && rename_if.lane_valid[lane];
      lane_rank[lane] = 3'(lane);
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

  // Each thread's ages of the lanes are formed before the thread picks
  age_t [NumThreads-1:0][BundleWidth-1:0] thread_age;
  age_t [BundleWidth-1:0]                 lane_age;

  always_comb begin
    for (int lane = 0; lane < BundleWidth; lane++) begin
      for (int t = 0; t < NumThreads; t++) begin
        thread_age[t][lane] = age_q[t] + age_t'(lane);
      end
      lane_age[lane] = thread_age[thread][lane];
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

  // The lowest two free rows. Each row learns from a parallel prefix whether one or two free
  // rows lie below it, so the second pick does not wait on the first, and no pick is a chain
  // over the rows. No free row gives row 0.
  function automatic logic [1:0][RobRowWidth-1:0] lowest_two(logic [RobRows-1:0] free);
    logic [1:0][RobRowWidth-1:0] pick;
    logic [   RobRows-1:0]       any_upto;
    logic [   RobRows-1:0]       many_upto;
    logic [   RobRows-1:0]       any_below;
    logic [   RobRows-1:0]       many_below;
    any_upto  = free;
    many_upto = '0;
    for (int step = 1; step < RobRows; step = step * 2) begin
      logic [RobRows-1:0] any_last;
      logic [RobRows-1:0] many_last;
      any_last  = any_upto;
      many_last = many_upto;
      for (int row = step; row < RobRows; row++) begin
        any_upto[row] = any_last[row] || any_last[row-step];
        many_upto[row] = many_last[row] || many_last[row-step]
            || (any_last[row] && any_last[row-step]);
      end
    end
    any_below  = {any_upto[RobRows-2:0], 1'b0};
    many_below = {many_upto[RobRows-2:0], 1'b0};
    pick = '0;
    for (int row = 0; row < RobRows; row++) begin
      pick[0] = pick[0] | ({RobRowWidth{free[row] && !any_below[row]}} & RobRowWidth'(row));
      pick[1] = pick[1]
          | ({RobRowWidth{free[row] && any_below[row] && !many_below[row]}} & RobRowWidth'(row));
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

  // The lanes are packed, so the bundle spills out of the tail row when the lane at the
  // tail's free count is valid, and takes a second row when the lane four beyond it is. The
  // rows are found for each thread before the thread picks.
  logic [NumThreads-1:0][1:0] thread_rows;

  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      logic [2:0] free;
      free           = tail_valid_q[t] ? 3'd4 - 3'(tail_col_q[t]) : 3'd0;
      thread_rows[t] = 2'd0;
      if (held_present_q[free]) begin
        thread_rows[t] = (free < 3'(BundleWidth - 4) && held_present_q[free+3'd4]) ? 2'd2 : 2'd1;
      end
    end
  end

  always_comb begin
    tail_free = tail_valid_q[thread] ? 3'd4 - 3'(tail_col_q[thread]) : 3'd0;
    spill     = (lane_count > tail_free) ? lane_count - tail_free : 3'd0;
    new_rows  = thread_rows[thread];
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
      rob_if.entry[lane].age      = lane_age[lane];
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

  // The bundle in R3 is steered from terms registered a cycle ahead, so that it only picks
  // its split. They count the occupancy of the cycle before R3 with the lanes of the bundles
  // in D in that cycle and in R3's cycle as held, which is never less than the occupancy of
  // R3's cycle, and thread select's count of the bundles in R1 to D still covers the bundle.
  logic [NumBanks-1:0][NumThreads-1:0][BankIndexWidth-1:0] bank_room;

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
  end

  logic [BundleWidth-1:0][1:0] lane_bank;
  logic [BundleWidth-1:0][1:0] lane_bank_q;

  // ---------------------------------------------------------------------------
  // Terms of the next cycle
  // ---------------------------------------------------------------------------

  // The rooms and the skew of bank 1 over bank 0 are kept as thermometers, bit m set for a
  // value of at least m. Lanes that the bundle in R3 adds to a bank shift a thermometer
  // formed early, so the split only picks bits and no adder waits for it. Lanes of the own
  // thread lower the room one for one, and lanes of the other thread lower it only below
  // the bank's free entries, since the other thread keeps its unused share.
  localparam int CountWidth = BankIndexWidth + 2;
  localparam int RoomBits   = BundleWidth + 2;
  localparam int ShiftBits  = RoomBits + BundleWidth;
  localparam int Options    = BundleWidth + 1;
  localparam int Deltas     = 2 * BundleWidth + 1;
  localparam int SkewLow    = 2 - BundleWidth;
  localparam int SkewBits   = 2 * BundleWidth - 1;
  localparam int BaseLow    = SkewLow - BundleWidth;
  localparam int BaseBits   = SkewBits + 2 * BundleWidth;

  typedef logic [CountWidth-1:0] occupancy_t;
  typedef logic [RoomBits-1:0] room_therm_t;
  typedef logic [SkewBits-1:0] skew_therm_t;
  typedef logic signed [CountWidth+1:0] amount_t;

  function automatic logic [ShiftBits-1:0] shift_therm(amount_t value);
    logic [ShiftBits-1:0] therm;
    for (int m = 0; m < ShiftBits; m++) begin
      therm[m] = value >= amount_t'(m);
    end
    return therm;
  endfunction

  occupancy_t  [         1:0]                                held_lanes_q;
  room_therm_t [         1:0][NumThreads-1:0]                room_q;
  skew_therm_t                                               skew_q;
  logic        [         1:0][NumThreads-1:0][ShiftBits-1:0] room_base;
  logic        [         1:0][ ShiftBits-1:0]                free_base;
  logic        [BaseBits-1:0]                                skew_base;

  // The held lanes belong to one thread, so each bank's total is the sum of its two counts and
  // its held lanes, and the skew takes the held lanes' difference apart from the counts
  always_comb begin
    occupancy_t [1:0][NumThreads-1:0] occupied;
    occupancy_t [1:0]                 counted;
    occupancy_t [1:0]                 total;
    amount_t                          skew;
    for (int bank = 0; bank < 2; bank++) begin
      for (int t = 0; t < NumThreads; t++) begin
        occupied[bank][t] = occupancy_t'(sched_if.count[bank][t])
            + ((held_thread_q == thread_t'(t)) ? held_lanes_q[bank] : '0);
      end
      counted[bank] = occupancy_t'(sched_if.count[bank][0])
          + occupancy_t'(sched_if.count[bank][1]);
      total[bank] = counted[bank] + held_lanes_q[bank];
      for (int t = 0; t < NumThreads; t++) begin
        occupancy_t kept;
        kept = (occupied[bank][1-t] > occupancy_t'(BankShare)) ? occupied[bank][1-t]
            : occupancy_t'(BankShare);
        room_base[bank][t] =
            shift_therm(amount_t'(BankEntries) - amount_t'(occupied[bank][t]) - amount_t'(kept));
      end
      free_base[bank] = shift_therm(amount_t'(BankEntries) - amount_t'(total[bank]));
    end
    skew = (amount_t'(counted[1]) - amount_t'(counted[0]))
        + (amount_t'(held_lanes_q[1]) - amount_t'(held_lanes_q[0]));
    for (int i = 0; i < BaseBits; i++) begin
      skew_base[i] = skew >= amount_t'(i + BaseLow);
    end
  end

  // ---------------------------------------------------------------------------
  // Split
  // ---------------------------------------------------------------------------

  // Bank 0 takes the fewest ALU lanes that leave bank 1 at most one entry ahead, within each
  // bank's room. That balance is half the skew once the fixed lanes and every ALU lane are
  // in place, rounded down. The split is at least k where the room of bank 1 needs it, or
  // where both the balance and the room of bank 0 allow it. Every skew compared lies within
  // the thermometer, from 2 - BundleWidth to BundleWidth.
  logic [NumThreads-1:0][Options-1:0][Options-1:0][Options-1:0][Options-1:0] split_table;
  logic [   Options-1:0]                                                     alu_onehot;
  logic [   Options-1:0]                                                     bank0_onehot;
  logic [   Options-1:0]                                                     bank1_onehot;
  logic [   Options-1:0]                                                     split_onehot;
  logic [NumThreads-1:0][Options-1:0]                                        thread_split;
  logic [    Deltas-1:0]                                                     lean_onehot;
  logic [   Options-1:0]                                                     shared1_onehot;

  always_comb begin
    split_table = '0;
    for (int t = 0; t < NumThreads; t++) begin
      for (int alu = 0; alu <= BundleWidth; alu++) begin
        for (int fixed0 = 0; fixed0 <= BundleWidth - alu; fixed0++) begin
          for (int fixed1 = 0; fixed1 <= BundleWidth - alu - fixed0; fixed1++) begin
            logic [Options:0] at_least;
            at_least = '0;
            at_least[0] = 1'b1;
            for (int k = 1; k <= alu; k++) begin
              at_least[k] = !room_q[1][t][alu+fixed1-k+1] || (room_q[0][t][k+fixed0]
                  && skew_q[2*k-fixed1+fixed0-alu-SkewLow]);
            end
            for (int k = 0; k <= alu; k++) begin
              split_table[t][alu][fixed0][fixed1][k] = at_least[k] && !at_least[k+1];
            end
          end
        end
      end
    end
    alu_onehot     = steer.alu_count;
    bank0_onehot   = steer.bank0_count;
    bank1_onehot   = steer.bank1_count;
    lean_onehot    = steer.lean;
    shared1_onehot = steer.shared1;
    thread_split   = '0;
    for (int alu = 0; alu <= BundleWidth; alu++) begin
      for (int fixed0 = 0; fixed0 <= BundleWidth - alu; fixed0++) begin
        for (int fixed1 = 0; fixed1 <= BundleWidth - alu - fixed0; fixed1++) begin
          if (alu_onehot[alu] && bank0_onehot[fixed0] && bank1_onehot[fixed1]) begin
            for (int t = 0; t < NumThreads; t++) begin
              thread_split[t] = thread_split[t] | split_table[t][alu][fixed0][fixed1];
            end
          end
        end
      end
    end

    // The thread picks last, so that it meets a few muxes only
    split_onehot = thread_split[rename_if.next_thread];
  end

  // ---------------------------------------------------------------------------
  // Registered terms
  // ---------------------------------------------------------------------------

  // Lanes that the split gives each bank, and the skew that bank 1 gains, all one-hot. A
  // dropped bundle takes none.
  logic [       1:0][Options-1:0] held_onehot;
  logic [Deltas-1:0]              delta_onehot;

  always_comb begin
    held_onehot  = '0;
    delta_onehot = '0;
    for (int k = 0; k <= BundleWidth; k++) begin
      for (int h = k; h <= BundleWidth; h++) begin
        held_onehot[0][h] = held_onehot[0][h] | (split_onehot[k] && bank0_onehot[h-k]);
      end
      for (int h = 0; h + k <= BundleWidth; h++) begin
        held_onehot[1][h] = held_onehot[1][h] | (split_onehot[k] && shared1_onehot[h+k]);
      end
      for (int d = 0; d + 2 * k < Deltas; d++) begin
        delta_onehot[d] = delta_onehot[d] | (split_onehot[k] && lean_onehot[d+2*k]);
      end
    end
    if (!rename_if.next_valid) begin
      held_onehot  = {2{Options'(1)}};
      delta_onehot = Deltas'(1) << BundleWidth;
    end
  end

  room_therm_t [1:0][NumThreads-1:0] room_next;
  skew_therm_t                       skew_next;

  always_comb begin
    room_next = '0;
    skew_next = '0;
    for (int bank = 0; bank < 2; bank++) begin
      for (int t = 0; t < NumThreads; t++) begin
        for (int h = 0; h < Options; h++) begin
          room_therm_t shifted;
          if (rename_if.next_thread == thread_t'(t)) begin
            shifted = room_base[bank][t][h+:RoomBits];
          end else begin
            shifted = room_base[bank][t][RoomBits-1:0] & free_base[bank][h+:RoomBits];
          end
          room_next[bank][t] = room_next[bank][t] | ({RoomBits{held_onehot[bank][h]}} & shifted);
        end
      end
    end
    for (int d = 0; d < Deltas; d++) begin
      skew_next = skew_next | ({SkewBits{delta_onehot[d]}}
          & skew_base[(2*BundleWidth-d)+:SkewBits]);
    end
  end

  // Reset leaves both banks empty
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int bank = 0; bank < 2; bank++) begin
        for (int t = 0; t < NumThreads; t++) begin
          room_q[bank][t] <= room_therm_t'(shift_therm(amount_t'(BankEntries - BankShare)));
        end
      end
      for (int j = 0; j < SkewBits; j++) begin
        skew_q[j] <= (j + SkewLow <= 0) ? 1'b1 : 1'b0;
      end
    end else begin
      room_q <= room_next;
      skew_q <= skew_next;
    end
  end

  // Fixed lanes keep their bank, and an ALU lane goes to bank 0 when it is among the first
  // ALU lanes that the split gives it
  always_comb begin
    for (int lane = 0; lane < BundleWidth; lane++) begin
      logic to_bank0;
      to_bank0 = 1'b0;
      for (int k = 0; k <= BundleWidth; k++) begin
        to_bank0 = to_bank0 || (split_onehot[k] && steer.first[k][lane]);
      end
      lane_bank[lane][1] = steer.fixed[2][lane] || steer.fixed[3][lane];
      lane_bank[lane][0] = steer.fixed[3][lane] || steer.fixed[1][lane]
          || (steer.alu[lane] && !to_bank0);
    end
  end

  // The banks place the lanes among their free entries in the same cycle. Each bank works out
  // its places for every possible split of the ALU lanes early, and the split only picks one.
  always_comb begin
    sched_if.next_alu   = rename_if.next_valid ? steer.alu : '0;
    sched_if.next_fixed = rename_if.next_valid ? steer.fixed : '0;
    sched_if.next_split = split_onehot;
  end

  // The held lanes are the counts that the split gives each bank, from their one-hot form
  occupancy_t [1:0] held_lanes;

  always_comb begin
    held_lanes = '0;
    for (int bank = 0; bank < 2; bank++) begin
      for (int h = 0; h <= BundleWidth; h++) begin
        held_lanes[bank] = held_lanes[bank] | ({CountWidth{held_onehot[bank][h]}} & occupancy_t'(h));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_lanes_q <= '0;
    end else begin
      held_lanes_q <= held_lanes;
    end
  end

  always_ff @(posedge clk) begin
    lane_bank_q <= lane_bank;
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

  // The busy marking takes the bundle without the reset gate. The table resets
  // first, and no bundle is in D in the cycle after a reset to read it.
  always_comb begin
    for (int lane = 0; lane < BundleWidth; lane++) begin
      read_tag[lane] = rename_if.lane[lane].src_tag;
      lane_dst_valid[lane] = rename_if.lane_valid[lane] && rename_if.lane[lane].dst_tag.valid;
      busy_valid[lane] = live && lane_dst_valid[lane];
      busy_tag[lane] = rename_if.lane[lane].dst_tag.tag;
    end
  end

  dsc_disp_ready u_ready (
      .clk           (clk),
      .rst_n         (rst_n),
      .next_tag      (rename_if.next_src_tag),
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
      sched_if.entry[lane].payload.age      = lane_age[lane];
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
      lsq_alloc[lane].age    = lane_age[lane];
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
      capture_if.lane[lane].age         = lane_age[lane];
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
    avail_if.bank_held     = sched_if.count;
    avail_if.lane_bank     = lane_bank_q;
    avail_if.load_credits  = load_credits_q;
    avail_if.store_credits = store_credits_q;
  end

endmodule
