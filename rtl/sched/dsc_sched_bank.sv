// =============================================================================
// dsc_sched_bank.sv : one scheduler bank, wakeup and select
// =============================================================================

module dsc_sched_bank
  import dsc_pkg::*;
#(
    parameter  int Entries  = BankEntries,
    localparam int NumPorts = 3
) (
    input logic clk,
    input logic rst_n,

    // Bank number, a constant of the instance
    input logic [1:0] bank,

    // Dispatch writes steered to this bank
    input logic         [BundleWidth-1:0] write_valid,
    input sched_write_t [BundleWidth-1:0] write_entry,

    // Wake buses
    input logic    [NumWakeBuses-1:0] wake_valid,
    input ptag_t   [NumWakeBuses-1:0] wake_tag,
    input poison_t [NumWakeBuses-1:0] wake_poison,

    // Poison masks and demotion of the next cycle, and load bits
    input poison_t                       clear_next,
    input poison_t                       cancel_next,
    input poison_t                       miss_next,
    input logic       [  NumThreads-1:0] demote_next,
    input logic       [NumLoadPorts-1:0] bit_ready,
    input poison_id_t [NumLoadPorts-1:0] bit_id,

    // Squash
    input logic [NumThreads-1:0] flush_valid,
    input logic [NumThreads-1:0] flush_all,
    input age_t [NumThreads-1:0] flush_age,

    // Oldest uncommitted uop per thread
    input logic [NumThreads-1:0] head_valid,
    input age_t [NumThreads-1:0] head_age,

    // Port reservations
    input logic [NumPorts-1:0][NumLatClasses-1:0] class_busy,

    // Selected uops
    output logic       [NumPorts-1:0] issue_valid,
    output issue_t     [NumPorts-1:0] issue,
    output lat_class_e [NumPorts-1:0] issue_class,

    // Occupancy and waiting operands
    output logic [NumThreads-1:0][BankIndexWidth-1:0]      count,
    output logic [NumThreads-1:0][               1:0][6:0] waiting
);

  // ===========================================================================
  // Ports of this bank
  // ===========================================================================

  // Port A takes the oldest request, port B the oldest left, port C (bank 2 only) is separate
  function automatic logic port_takes(logic [1:0] number, logic [1:0] port, fu_e fu);
    logic [3:0] bank_port;
    bank_port = {number, port};
    case (bank_port)
      {2'd0, 2'd0} :               return fu inside {FuAlu, FuMul};
      {2'd0, 2'd1} :               return fu inside {FuAlu, FuDiv};
      {2'd1, 2'd0} :               return fu == FuAlu;
      {2'd1, 2'd1} :               return fu inside {FuAlu, FuBr, FuJal, FuJalr, FuCsr, FuSys};
      {2'd2, 2'd0}, {2'd2, 2'd1} : return fu == FuLoad;
      {2'd2, 2'd2} :               return fu inside {FuStore, FuAmo};
      {2'd3, 2'd0} :               return fu == FuFpu;
      {2'd3, 2'd1} :               return fu inside {FuFpu, FuFdiv};
      default:                     return 1'b0;
    endcase
  endfunction

  logic is_load_bank;

  assign is_load_bank = bank == 2'd2;

  // ===========================================================================
  // Entry state
  // ===========================================================================

  typedef struct packed {
    thread_t                  thread;
    rob_id_t                  rob_id;
    age_t                     age;
    uop_t                     uop;
    fetch_id_t                fetch_id;
    ptag_ref_t [NumSrcs-1:0]  src_tag;
    ptag_ref_t                dst_tag;
    ckpt_ref_t                ckpt;
    logic [NumPorts-1:0]      port_ok;
    logic [NumLatClasses-1:0] lat_onehot;
    lat_class_e               lat;
    logic                     serial;
  } payload_t;

  logic     [Entries-1:0]              valid_q;
  logic     [Entries-1:0]              issued_q;
  logic     [Entries-1:0][NumSrcs-1:0] ready_q;
  poison_t  [Entries-1:0][NumSrcs-1:0] poison_q;
  logic     [Entries-1:0]              own_valid_q;
  poison_t  [Entries-1:0]              own_bit_q;
  logic     [Entries-1:0]              fill_q;
  logic     [Entries-1:0]              oldest_q;
  logic     [Entries-1:0][Entries-1:0] older_q;
  payload_t [Entries-1:0]              payload_q;

  logic     [Entries-1:0]              valid_d;
  logic     [Entries-1:0]              issued_d;
  logic     [Entries-1:0]              own_valid_d;
  poison_t  [Entries-1:0]              own_bit_d;
  logic     [Entries-1:0]              fill_d;
  logic     [Entries-1:0]              valid_kept;

  // ===========================================================================
  // Clock gate
  // ===========================================================================

  logic                                bank_enable;
  logic                                bank_clk;

  assign bank_enable = !rst_n || (|valid_q) || (|write_valid);

  dsc_clock_gate u_gate (
      .clk        (clk),
      .enable     (bank_enable),
      .test_enable(1'b0),
      .gated_clk  (bank_clk)
  );

  // ===========================================================================
  // Poison masks
  // ===========================================================================

  // Each bank keeps its own copy of the masks that act this cycle, registered from the
  // replay unit's next-cycle values, so that they start the select loop from a local flop
  // with a small fan-out. The clock is not gated, so a bank that wakes sees current masks.
  poison_t                  clear;
  poison_t                  cancel;
  poison_t                  miss;
  logic    [NumThreads-1:0] demote;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear  <= '0;
      cancel <= '0;
      miss   <= '0;
      demote <= '0;
    end else begin
      clear  <= clear_next;
      cancel <= cancel_next;
      miss   <= miss_next;
      demote <= demote_next;
    end
  end

  // ===========================================================================
  // Entry status
  // ===========================================================================

  logic    [Entries-1:0] all_ready;
  logic    [Entries-1:0] squash;
  logic    [Entries-1:0] serial_ok;
  logic    [Entries-1:0] cancel_hit;
  logic    [Entries-1:0] own_cancel;
  logic    [Entries-1:0] own_miss;
  logic    [Entries-1:0] own_clear;
  logic    [Entries-1:0] replay_now;
  logic    [Entries-1:0] demoted;
  poison_t [Entries-1:0] poison_union;

  // Dispatch writes an absent source ready with no poison, and nothing changes it after, so
  // the select loop reads the operand flops without the source valid bits
  logic [Entries-1:0][NumSrcs-1:0] src_valid;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      thread_t thread;
      thread = payload_q[e].thread;
      for (int s = 0; s < NumSrcs; s++) begin
        src_valid[e][s] = payload_q[e].src_tag[s].valid;
      end
      all_ready[e]    = &ready_q[e];
      poison_union[e] = '0;
      for (int s = 0; s < NumSrcs; s++) begin
        poison_union[e] = poison_union[e] | poison_q[e][s];
      end
      cancel_hit[e] = |(poison_union[e] & cancel);
      own_cancel[e] = own_valid_q[e] && |(own_bit_q[e] & cancel);
      own_miss[e] = own_valid_q[e] && |(own_bit_q[e] & miss);
      own_clear[e] = own_valid_q[e] && |(own_bit_q[e] & clear);
      squash[e] = flush_valid[thread] &&
          (flush_all[thread] || !age_younger(flush_age[thread], payload_q[e].age));
      serial_ok[e] = !payload_q[e].serial || oldest_q[e];
      demoted[e] = demote[thread];
    end
  end

  // A load whose own bit is cancelled as a conflict waits again and can be selected at once
  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      replay_now[e] = own_cancel[e] && !own_miss[e];
    end
  end

  // ===========================================================================
  // Select
  // ===========================================================================

  // Entries ahead of e: demoted entries come after every other, then dispatch order
  logic [Entries-1:0][Entries-1:0] ahead;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      ahead[e] = demoted[e] ? (older_q[e] | ~demoted) : (older_q[e] & ~demoted);
    end
  end

  function automatic logic at_least_two(logic [Entries-1:0] bits);
    logic [31:0] any_set;
    logic [31:0] many_set;
    any_set = '0;
    many_set = '0;
    any_set[Entries-1:0] = bits;
    for (int width = 32; width > 1; width >>= 1) begin
      for (int i = 0; i < width / 2; i++) begin
        many_set[i] = many_set[2*i] || many_set[2*i+1] || (any_set[2*i] && any_set[2*i+1]);
        any_set[i]  = any_set[2*i] || any_set[2*i+1];
      end
    end
    return many_set[0];
  endfunction

  // Everything but the reservation and the load bit is common to the ports. A squash is
  // applied after the grant rather than here, to keep the flush age compare out of the
  // wakeup and select loop; a squashed winner leaves its port idle for that cycle.
  logic [Entries-1:0] candidate;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      candidate[e] = rst_n && valid_q[e] && (!issued_q[e] || replay_now[e]) && all_ready[e]
          && serial_ok[e] && !cancel_hit[e];
    end
  end

  logic [NumPorts-1:0][Entries-1:0] request;
  logic [NumPorts-1:0][Entries-1:0] first;
  logic [ Entries-1:0]              second_b;
  logic                             collide;

  logic [NumPorts-1:0][Entries-1:0] grant;

  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      for (int e = 0; e < Entries; e++) begin
        request[port][e] = candidate[e] && payload_q[e].port_ok[port]
            && !(|(class_busy[port] & payload_q[e].lat_onehot));
        if (is_load_bank && port < NumLoadPorts) begin
          request[port][e] = request[port][e] && bit_ready[port];
        end
      end
    end
    for (int port = 0; port < NumPorts; port++) begin
      for (int e = 0; e < Entries; e++) begin
        first[port][e] = request[port][e] && !(|(request[port] & ahead[e]));
      end
    end
    for (int e = 0; e < Entries; e++) begin
      second_b[e] = request[1][e] && (|(request[1] & ahead[e])) &&
          !at_least_two(request[1] & ahead[e]);
    end
    collide  = |(first[1] & first[0]);
    grant[0] = first[0];
    grant[1] = collide ? second_b : first[1];
    grant[2] = first[2];
  end

  logic [Entries-1:0] selected;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      selected[e] = grant[0][e] || grant[1][e] || grant[2][e];
    end
  end

  // ===========================================================================
  // Issue payload
  // ===========================================================================

  // Port B's broadcast fields are read out by both of its candidates and chosen after, so
  // that the tag reaches the buses without waiting for the grant
  ptag_ref_t wake_b_tag;
  poison_t   wake_b_poison;

  always_comb begin
    ptag_ref_t first_tag;
    ptag_ref_t second_tag;
    poison_t   first_poison;
    poison_t   second_poison;
    first_tag     = '0;
    second_tag    = '0;
    first_poison  = '0;
    second_poison = '0;
    for (int e = 0; e < Entries; e++) begin
      first_tag     = first_tag | ({$bits(ptag_ref_t) {first[1][e]}} & payload_q[e].dst_tag);
      second_tag    = second_tag | ({$bits(ptag_ref_t) {second_b[e]}} & payload_q[e].dst_tag);
      first_poison  = first_poison | ({PoisonWidth{first[1][e]}} & poison_union[e]);
      second_poison = second_poison | ({PoisonWidth{second_b[e]}} & poison_union[e]);
    end
    wake_b_tag    = collide ? second_tag : first_tag;
    wake_b_poison = collide ? second_poison : first_poison;
  end

  // Grants are one-hot, so the payload is an AND-OR of the entries
  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      payload_t picked;
      poison_t  picked_poison;
      picked        = '0;
      picked_poison = '0;
      for (int e = 0; e < Entries; e++) begin
        picked        = picked | ({$bits(payload_t) {grant[port][e]}} & payload_q[e]);
        picked_poison = picked_poison | ({PoisonWidth{grant[port][e]}} & poison_union[e]);
      end
      issue_valid[port]    = |(grant[port] & ~squash);
      issue[port]          = '0;
      issue[port].thread   = picked.thread;
      issue[port].rob_id   = picked.rob_id;
      issue[port].age      = picked.age;
      issue[port].uop      = picked.uop;
      issue[port].fetch_id = picked.fetch_id;
      issue[port].src_tag  = picked.src_tag;
      issue[port].dst_tag  = picked.dst_tag;
      issue[port].ckpt     = picked.ckpt;
      issue[port].poison   = picked_poison & ~clear;
      issue_class[port]    = picked.lat;
      if (port == 1) begin
        issue[port].dst_tag = wake_b_tag;
        issue[port].poison  = wake_b_poison & ~clear;
      end
      if (is_load_bank && port < NumLoadPorts) begin
        issue[port].load_bit_valid = issue_valid[port];
        issue[port].load_bit       = bit_id[port];
      end
    end
  end

  // ===========================================================================
  // Write slots
  // ===========================================================================

  // Lane w takes the free entry whose count of lower free entries equals w's rank
  logic [    Entries-1:0]                  free;
  logic [    Entries-1:0][            4:0] free_rank;
  logic [BundleWidth-1:0][            2:0] lane_rank;
  logic [    Entries-1:0][BundleWidth-1:0] write_hit;

  assign free = ~valid_q;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      logic [Entries-1:0] below;
      below = '0;
      for (int f = 0; f < e; f++) begin
        below[f] = free[f];
      end
      free_rank[e] = 5'($countones(below));
    end
    for (int w = 0; w < BundleWidth; w++) begin
      lane_rank[w] = '0;
      for (int lower = 0; lower < w; lower++) begin
        lane_rank[w] = lane_rank[w] + 3'(write_valid[lower]);
      end
    end
    for (int e = 0; e < Entries; e++) begin
      for (int w = 0; w < BundleWidth; w++) begin
        write_hit[e][w] = write_valid[w] && free[e] && free_rank[e] == 5'(lane_rank[w]);
      end
    end
  end

  logic         [    Entries-1:0]              written;
  logic         [BundleWidth-1:0][Entries-1:0] lower_lanes;
  payload_t     [BundleWidth-1:0]              lane_payload;
  sched_write_t [    Entries-1:0]              entry_write;
  payload_t     [    Entries-1:0]              entry_payload;

  always_comb begin
    for (int w = 0; w < BundleWidth; w++) begin
      lower_lanes[w] = '0;
      for (int lower = 0; lower < w; lower++) begin
        for (int e = 0; e < Entries; e++) begin
          lower_lanes[w][e] = lower_lanes[w][e] || write_hit[e][lower];
        end
      end
    end
    for (int e = 0; e < Entries; e++) begin
      written[e]       = |write_hit[e];
      entry_write[e]   = '0;
      entry_payload[e] = '0;
      for (int w = 0; w < BundleWidth; w++) begin
        entry_write[e] = entry_write[e] |
            ({$bits(sched_write_t) {write_hit[e][w]}} & write_entry[w]);
        entry_payload[e] = entry_payload[e] |
            ({$bits(payload_t) {write_hit[e][w]}} & lane_payload[w]);
      end
    end
  end

  always_comb begin
    for (int w = 0; w < BundleWidth; w++) begin
      lat_class_e lat;
      lat                      = lat_class(write_entry[w].payload.uop.fu);
      lane_payload[w].thread   = write_entry[w].payload.thread;
      lane_payload[w].rob_id   = write_entry[w].payload.rob_id;
      lane_payload[w].age      = write_entry[w].payload.age;
      lane_payload[w].uop      = write_entry[w].payload.uop;
      lane_payload[w].fetch_id = write_entry[w].payload.fetch_id;
      lane_payload[w].src_tag  = write_entry[w].payload.src_tag;
      lane_payload[w].dst_tag  = write_entry[w].payload.dst_tag;
      lane_payload[w].ckpt     = write_entry[w].payload.ckpt;
      lane_payload[w].lat      = lat;
      lane_payload[w].serial   = is_serializing(write_entry[w].payload.uop.fu);
      for (int c = 0; c < NumLatClasses; c++) begin
        lane_payload[w].lat_onehot[c] = lat == lat_class_e'(c);
      end
      for (int port = 0; port < NumPorts; port++) begin
        lane_payload[w].port_ok[port] = port_takes(bank, 2'(port), write_entry[w].payload.uop.fu);
      end
    end
  end

  // ===========================================================================
  // Serializing uops
  // ===========================================================================

  // A serializing uop issues from the cycle after it is seen as its thread's oldest, which
  // keeps the head age compare out of the select loop. Only a squash can end that state, and
  // an entry written this cycle is younger than every uop in the ROB.
  always_ff @(posedge bank_clk) begin
    if (!rst_n) begin
      oldest_q <= '0;
    end else begin
      for (int e = 0; e < Entries; e++) begin
        oldest_q[e] <= !written[e] && head_valid[payload_q[e].thread]
            && head_age[payload_q[e].thread] == payload_q[e].age;
      end
    end
  end

  // ===========================================================================
  // Fill of a missed load
  // ===========================================================================

  // A missed load keeps its entry until the late wakeup of its destination
  logic [Entries-1:0] filled;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      filled[e] = 1'b0;
      for (int lane = 0; lane < NumLateLanes; lane++) begin
        if (wake_valid[NumIssuePorts+lane] && wake_tag[NumIssuePorts+lane]
            == payload_q[e].dst_tag.tag) begin
          filled[e] = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Control next state
  // ===========================================================================

  always_comb begin
    valid_d     = valid_q;
    issued_d    = issued_q;
    own_valid_d = own_valid_q;
    own_bit_d   = own_bit_q;
    fill_d      = fill_q;

    for (int e = 0; e < Entries; e++) begin
      logic pending;

      // Own load bit, held one-hot: freed by its outcome, or by a cancel of the load itself
      if (own_clear[e] || own_cancel[e] || cancel_hit[e]) begin
        own_valid_d[e] = 1'b0;
      end
      if (own_miss[e] && payload_q[e].dst_tag.valid) begin
        fill_d[e] = 1'b1;
      end
      if (fill_q[e] && filled[e]) begin
        fill_d[e] = 1'b0;
      end
      if (grant[0][e] && is_load_bank) begin
        own_valid_d[e] = 1'b1;
        own_bit_d[e]   = poison_t'(1) << bit_id[0];
      end
      if (grant[1][e] && is_load_bank) begin
        own_valid_d[e] = 1'b1;
        own_bit_d[e]   = poison_t'(1) << bit_id[1];
      end

      // A cancelled entry returns to waiting, a selected one stays while any poison is pending
      if (cancel_hit[e] || replay_now[e]) begin
        issued_d[e] = 1'b0;
      end
      if (selected[e]) begin
        issued_d[e] = 1'b1;
      end
      pending = own_valid_d[e] || fill_d[e] || |(poison_union[e] & ~clear);
      if (issued_d[e] && !pending) begin
        valid_d[e]  = 1'b0;
        issued_d[e] = 1'b0;
      end

      if (squash[e]) begin
        valid_d[e]     = 1'b0;
        issued_d[e]    = 1'b0;
        own_valid_d[e] = 1'b0;
        fill_d[e]      = 1'b0;
      end
      valid_kept[e] = valid_d[e];

      if (written[e]) begin
        valid_d[e]     = 1'b1;
        issued_d[e]    = 1'b0;
        own_valid_d[e] = 1'b0;
        fill_d[e]      = 1'b0;
      end
    end
  end

  always_ff @(posedge bank_clk) begin
    if (!rst_n) begin
      valid_q     <= '0;
      issued_q    <= '0;
      own_valid_q <= '0;
      fill_q      <= '0;
    end else begin
      valid_q     <= valid_d;
      issued_q    <= issued_d;
      own_valid_q <= own_valid_d;
      fill_q      <= fill_d;
    end
  end

  always_ff @(posedge bank_clk) begin
    own_bit_q <= own_bit_d;
  end

  // ===========================================================================
  // Age matrix
  // ===========================================================================

  // A new entry is younger than every entry held and than lower lanes of its bundle
  always_ff @(posedge bank_clk) begin
    if (!rst_n) begin
      older_q <= '0;
    end else begin
      for (int e = 0; e < Entries; e++) begin
        logic [Entries-1:0] lower;
        lower = '0;
        for (int w = 0; w < BundleWidth; w++) begin
          lower = lower | ({Entries{write_hit[e][w]}} & lower_lanes[w]);
        end
        for (int other = 0; other < Entries; other++) begin
          if (written[other]) begin
            older_q[e][other] <= 1'b0;
          end
        end
        if (written[e]) begin
          older_q[e] <= valid_q | lower;
        end
      end
    end
  end

  // ===========================================================================
  // Operands
  // ===========================================================================

  // A cancel acts before the cycle's broadcasts, as in the ready table
  logic    [Entries-1:0][NumSrcs-1:0] operand_cancel;
  logic    [Entries-1:0][NumSrcs-1:0] operand_hit;
  poison_t [Entries-1:0][NumSrcs-1:0] operand_hit_poison;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      for (int s = 0; s < NumSrcs; s++) begin
        operand_cancel[e][s]     = ready_q[e][s] && |(poison_q[e][s] & cancel);
        operand_hit[e][s]        = 1'b0;
        operand_hit_poison[e][s] = '0;
        for (int b = 0; b < NumWakeBuses; b++) begin
          if (wake_valid[b] && wake_tag[b] == payload_q[e].src_tag[s].tag) begin
            operand_hit[e][s]        = 1'b1;
            operand_hit_poison[e][s] = operand_hit_poison[e][s] | wake_poison[b];
          end
        end
      end
    end
  end

  // A comparator is enabled only for a waiting operand of a valid entry
  always_ff @(posedge bank_clk) begin
    for (int e = 0; e < Entries; e++) begin
      for (int s = 0; s < NumSrcs; s++) begin
        if (written[e]) begin
          ready_q[e][s]  <= entry_write[e].src_ready[s];
          poison_q[e][s] <= entry_write[e].src_poison[s];
        end else if (valid_q[e] && payload_q[e].src_tag[s].valid
                     && (!ready_q[e][s] || operand_cancel[e][s]) && operand_hit[e][s]) begin
          ready_q[e][s]  <= 1'b1;
          poison_q[e][s] <= operand_hit_poison[e][s];
        end else if (operand_cancel[e][s]) begin
          ready_q[e][s]  <= 1'b0;
          poison_q[e][s] <= '0;
        end else begin
          poison_q[e][s] <= poison_q[e][s] & ~clear;
        end
      end
    end
  end

  // ===========================================================================
  // Payload
  // ===========================================================================

  always_ff @(posedge bank_clk) begin
    for (int e = 0; e < Entries; e++) begin
      if (written[e]) begin
        payload_q[e] <= entry_payload[e];
      end
    end
  end

  // ===========================================================================
  // Occupancy and comparators
  // ===========================================================================

  // The occupancy is kept in flops, so that dispatch reads it early in the cycle. A bundle
  // is of one thread, so the writes add to that thread alone.
  logic [NumThreads-1:0][BankIndexWidth-1:0] count_q;
  logic [NumThreads-1:0][BankIndexWidth-1:0] count_d;
  logic                                      write_thread;

  always_comb begin
    write_thread = 1'b0;
    for (int w = 0; w < BundleWidth; w++) begin
      write_thread = write_thread | (write_valid[w] & write_entry[w].payload.thread);
    end
    for (int t = 0; t < NumThreads; t++) begin
      logic [Entries-1:0] leaving;
      for (int e = 0; e < Entries; e++) begin
        leaving[e] = valid_q[e] && !valid_kept[e] && payload_q[e].thread == thread_t'(t);
      end
      count_d[t] = count_q[t] - BankIndexWidth'($countones(leaving));
      if (write_thread == thread_t'(t)) begin
        count_d[t] = count_d[t] + BankIndexWidth'($countones(write_valid));
      end
    end
  end

  always_ff @(posedge bank_clk) begin
    if (!rst_n) begin
      count_q <= '0;
    end else begin
      count_q <= count_d;
    end
  end

  assign count = count_q;

  logic [Entries-1:0] entry_thread;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      entry_thread[e] = payload_q[e].thread;
    end
    for (int t = 0; t < NumThreads; t++) begin
      logic [Entries-1:0][NumSrcs-1:0] open_int;
      logic [Entries-1:0][NumSrcs-1:0] open_fp;
      for (int e = 0; e < Entries; e++) begin
        for (int s = 0; s < NumSrcs; s++) begin
          open_int[e][s] = valid_q[e] && entry_thread[e] == thread_t'(t)
              && src_valid[e][s] && !ready_q[e][s] && !payload_q[e].src_tag[s].tag.fp;
          open_fp[e][s] = valid_q[e] && entry_thread[e] == thread_t'(t)
              && src_valid[e][s] && !ready_q[e][s] && payload_q[e].src_tag[s].tag.fp;
        end
      end
      waiting[t][0] = 7'($countones(open_int));
      waiting[t][1] = 7'($countones(open_fp));
    end
  end

endmodule
