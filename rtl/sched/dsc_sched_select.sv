// =============================================================================
// dsc_sched_select.sv : bank select on its ports and issue
// =============================================================================

module dsc_sched_select
  import dsc_pkg::*;
#(
    parameter int Entries = BankEntries
) (
    input logic rst_n,
    input logic is_load_bank,

    // Entry status
    input logic         [     Entries-1:0]              valid_q,
    input logic         [     Entries-1:0]              issued_q,
    input logic         [     Entries-1:0]              replay_now,
    input logic         [     Entries-1:0]              all_ready,
    input logic         [     Entries-1:0]              serial_ok,
    input logic         [     Entries-1:0]              squash,
    input logic         [     Entries-1:0]              demoted,
    input logic         [     Entries-1:0][Entries-1:0] older_q,
    input sched_entry_t [     Entries-1:0]              payload_q,
    input poison_t      [     Entries-1:0]              poison_union,
    input poison_t                                      clear,
    input poison_t      [NumLoadPorts-1:0]              outcome_bit,
    input logic         [NumLoadPorts-1:0]              outcome_cancel,

    // Port reservations and load bits
    input logic       [   BankPorts-1:0][NumLatClasses-1:0] class_busy,
    input logic       [NumLoadPorts-1:0]                    bit_ready,
    input poison_id_t [NumLoadPorts-1:0]                    bit_id,

    output logic [BankPorts-1:0][Entries-1:0] request,
    output logic [BankPorts-1:0][Entries-1:0] grant,
    output logic [  Entries-1:0]              selected,

    // Selected uops
    output logic       [BankPorts-1:0] issue_valid,
    output logic       [BankPorts-1:0] issue_wake,
    output logic       [BankPorts-1:0] issue_cancel,
    output issue_t     [BankPorts-1:0] issue,
    output lat_class_e [BankPorts-1:0] issue_class
);

  // ===========================================================================
  // Order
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

  // ===========================================================================
  // Requests and grants
  // ===========================================================================

  // Everything but the reservation and the load bit is common to the ports. A squash is
  // applied after the grant rather than here, to keep the flush age compare out of the
  // wakeup and select loop, and a squashed winner leaves its port idle for that cycle. A
  // cancel has already made its operands not ready in the cycle before. The reset gates
  // the issue valid alone, because it clears valid_q and every register behind the grants.
  logic [Entries-1:0] candidate;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      candidate[e] = valid_q[e] && (!issued_q[e] || replay_now[e]) && all_ready[e] && serial_ok[e];
    end
  end

  // A load port grants only while it holds a free poison bit. The bit gates the picks after
  // the age order rather than the requests, so that it does not wait on the order. Port B
  // then takes port A's pick when port A has no bit, as it would with port A's requests off.
  logic [BankPorts-1:0]              port_open;
  logic [BankPorts-1:0][Entries-1:0] first;
  logic [  Entries-1:0]              second_b;
  logic                              collide;

  always_comb begin
    for (int port = 0; port < BankPorts; port++) begin
      port_open[port] = !(is_load_bank && port < NumLoadPorts) || bit_ready[port];
      for (int e = 0; e < Entries; e++) begin
        request[port][e] = candidate[e] && payload_q[e].port_ok[port]
            && !(|(class_busy[port] & payload_q[e].lat_onehot));
      end
    end
    for (int port = 0; port < BankPorts; port++) begin
      for (int e = 0; e < Entries; e++) begin
        first[port][e] = request[port][e] && !(|(request[port] & ahead[e]));
      end
    end
    for (int e = 0; e < Entries; e++) begin
      second_b[e] = request[1][e] && (|(request[1] & ahead[e])) &&
          !at_least_two(request[1] & ahead[e]);
    end
    collide  = port_open[0] && |(first[1] & first[0]);
    grant[0] = port_open[0] ? first[0] : '0;
    grant[1] = !port_open[1] ? '0 : collide ? second_b : first[1];
    grant[2] = port_open[2] ? first[2] : '0;
  end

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
    wake_b_tag    = !port_open[1] ? '0 : collide ? second_tag : first_tag;
    wake_b_poison = !port_open[1] ? '0 : collide ? second_poison : first_poison;
  end

  // A selected single-cycle uop with a destination drives its port's bus in this cycle.
  // The condition is taken per entry before the grant, so the bus valid is one AND-OR
  // behind the grant, and port B picks between its two candidates as for the tag. The squash
  // is left out to keep the flush input off the wakeup. A squashed uop's bus is harmless,
  // because every reader of its tag is squashed in the same cycle and the tag is marked busy
  // again when it is next allocated.
  logic [Entries-1:0] wakes_now;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      wakes_now[e] = payload_q[e].lat == LatClassAlu && payload_q[e].dst_tag.valid;
    end
    issue_wake[0] = port_open[0] && |(first[0] & wakes_now);
    issue_wake[1] = port_open[1] && (collide ? |(second_b & wakes_now) : |(first[1] & wakes_now));
    issue_wake[2] = port_open[2] && |(first[2] & wakes_now);
  end

  // Each entry's poison is matched against the bit of each load port's outcome before the
  // grant, and the late outcome gates the match of each entry, so that the buses carry a
  // cancel bit one AND-OR behind the grant and the wakeup never waits on a match of the
  // picked poison
  logic [Entries-1:0] cancel_next_hit;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      logic [NumLoadPorts-1:0] depends;
      for (int p = 0; p < NumLoadPorts; p++) begin
        depends[p] = |(poison_union[e] & ~clear & outcome_bit[p]);
      end
      cancel_next_hit[e] = |(depends & outcome_cancel);
    end
    issue_cancel[0] = port_open[0] && |(first[0] & cancel_next_hit);
    issue_cancel[1] = port_open[1]
        && (collide ? |(second_b & cancel_next_hit) : |(first[1] & cancel_next_hit));
    issue_cancel[2] = port_open[2] && |(first[2] & cancel_next_hit);
  end

  // Grants are one-hot, so the payload is an AND-OR of the entries
  always_comb begin
    for (int port = 0; port < BankPorts; port++) begin
      sched_entry_t picked;
      poison_t      picked_poison;
      picked        = '0;
      picked_poison = '0;
      for (int e = 0; e < Entries; e++) begin
        picked        = picked | ({$bits(sched_entry_t) {grant[port][e]}} & payload_q[e]);
        picked_poison = picked_poison | ({PoisonWidth{grant[port][e]}} & poison_union[e]);
      end
      issue_valid[port]    = rst_n && |(grant[port] & ~squash);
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

endmodule
