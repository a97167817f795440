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

    // Poison, demotion and load bits
    input poison_t                       clear,
    input poison_t                       cancel,
    input logic       [  NumThreads-1:0] demote,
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
    thread_t                 thread;
    rob_id_t                 rob_id;
    age_t                    age;
    uop_t                    uop;
    fetch_id_t               fetch_id;
    ptag_ref_t [NumSrcs-1:0] src_tag;
    ptag_ref_t               dst_tag;
    ckpt_ref_t               ckpt;
    logic [2:0]              port_ok;
    lat_class_e              lat;
    logic                    serial;
  } payload_t;

  logic       [Entries-1:0]              valid_q;
  logic       [Entries-1:0]              issued_q;
  logic       [Entries-1:0][NumSrcs-1:0] ready_q;
  poison_t    [Entries-1:0][NumSrcs-1:0] poison_q;
  logic       [Entries-1:0]              own_valid_q;
  poison_id_t [Entries-1:0]              own_bit_q;
  logic       [Entries-1:0][Entries-1:0] older_q;
  payload_t   [Entries-1:0]              payload_q;

  logic       [Entries-1:0]              valid_d;
  logic       [Entries-1:0]              issued_d;
  logic       [Entries-1:0]              own_valid_d;
  poison_id_t [Entries-1:0]              own_bit_d;

  // ===========================================================================
  // Clock gate
  // ===========================================================================

  logic                                  bank_enable;
  logic                                  bank_clk;

  assign bank_enable = !rst_n || (|valid_q) || (|write_valid);

  dsc_clock_gate u_gate (
      .clk        (clk),
      .enable     (bank_enable),
      .test_enable(1'b0),
      .gated_clk  (bank_clk)
  );

  // ===========================================================================
  // Entry status
  // ===========================================================================

  logic    [Entries-1:0] all_ready;
  logic    [Entries-1:0] squash;
  logic    [Entries-1:0] serial_ok;
  logic    [Entries-1:0] cancel_hit;
  logic    [Entries-1:0] demoted;
  poison_t [Entries-1:0] poison_union;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      thread_t thread;
      thread          = payload_q[e].thread;
      all_ready[e]    = 1'b1;
      poison_union[e] = '0;
      for (int s = 0; s < NumSrcs; s++) begin
        if (payload_q[e].src_tag[s].valid) begin
          all_ready[e]    = all_ready[e] && ready_q[e][s];
          poison_union[e] = poison_union[e] | poison_q[e][s];
        end
      end
      cancel_hit[e] = |(poison_union[e] & cancel);
      squash[e] = flush_valid[thread] &&
          (flush_all[thread] || !age_younger(flush_age[thread], payload_q[e].age));
      serial_ok[e] = !payload_q[e].serial
          || (head_valid[thread] && head_age[thread] == payload_q[e].age);
      demoted[e] = demote[thread];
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

  logic [        2:0][Entries-1:0] request;
  logic [        2:0][Entries-1:0] first;
  logic [Entries-1:0]              second_b;
  logic [        2:0][Entries-1:0] grant;

  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      for (int e = 0; e < Entries; e++) begin
        request[port][e] = rst_n && valid_q[e] && !issued_q[e] && all_ready[e]
            && payload_q[e].port_ok[port] && !class_busy[port][payload_q[e].lat]
            && serial_ok[e] && !cancel_hit[e] && !squash[e];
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
    grant[0] = first[0];
    grant[1] = (|(first[1] & first[0])) ? second_b : first[1];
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

  always_comb begin
    for (int port = 0; port < NumPorts; port++) begin
      issue_valid[port] = |grant[port];
      issue[port]       = '0;
      issue_class[port] = LatClassAlu;
      for (int e = 0; e < Entries; e++) begin
        if (grant[port][e]) begin
          issue[port].thread   = payload_q[e].thread;
          issue[port].rob_id   = payload_q[e].rob_id;
          issue[port].age      = payload_q[e].age;
          issue[port].uop      = payload_q[e].uop;
          issue[port].fetch_id = payload_q[e].fetch_id;
          issue[port].src_tag  = payload_q[e].src_tag;
          issue[port].dst_tag  = payload_q[e].dst_tag;
          issue[port].ckpt     = payload_q[e].ckpt;
          issue[port].poison   = poison_union[e] & ~clear;
          issue_class[port]    = payload_q[e].lat;
        end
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

  // Lane w takes the free entry whose free rank equals w's rank among this bank's lanes
  logic [    Entries-1:0][            2:0] free_rank;
  logic [BundleWidth-1:0][            2:0] lane_rank;
  logic [    Entries-1:0][BundleWidth-1:0] write_hit;

  always_comb begin
    logic [2:0] seen;
    seen = '0;
    for (int e = 0; e < Entries; e++) begin
      free_rank[e] = seen;
      if (!valid_q[e] && seen != 3'(BundleWidth)) begin
        seen = seen + 3'd1;
      end
    end
    seen = '0;
    for (int w = 0; w < BundleWidth; w++) begin
      lane_rank[w] = seen;
      if (write_valid[w]) begin
        seen = seen + 3'd1;
      end
    end
    for (int e = 0; e < Entries; e++) begin
      for (int w = 0; w < BundleWidth; w++) begin
        write_hit[e][w] = write_valid[w] && !valid_q[e] && free_rank[e] == lane_rank[w];
      end
    end
  end

  logic     [    Entries-1:0]              written;
  logic     [BundleWidth-1:0][Entries-1:0] lower_lanes;
  logic     [    Entries-1:0][        2:0] lane_of;
  payload_t [BundleWidth-1:0]              lane_payload;

  always_comb begin
    logic [Entries-1:0] lower;
    lower = '0;
    for (int w = 0; w < BundleWidth; w++) begin
      lower_lanes[w] = lower;
      for (int e = 0; e < Entries; e++) begin
        lower[e] = lower[e] || write_hit[e][w];
      end
    end
    for (int e = 0; e < Entries; e++) begin
      written[e] = |write_hit[e];
      lane_of[e] = '0;
      for (int w = 0; w < BundleWidth; w++) begin
        if (write_hit[e][w]) begin
          lane_of[e] = 3'(w);
        end
      end
    end
  end

  always_comb begin
    for (int w = 0; w < BundleWidth; w++) begin
      lane_payload[w].thread   = write_entry[w].payload.thread;
      lane_payload[w].rob_id   = write_entry[w].payload.rob_id;
      lane_payload[w].age      = write_entry[w].payload.age;
      lane_payload[w].uop      = write_entry[w].payload.uop;
      lane_payload[w].fetch_id = write_entry[w].payload.fetch_id;
      lane_payload[w].src_tag  = write_entry[w].payload.src_tag;
      lane_payload[w].dst_tag  = write_entry[w].payload.dst_tag;
      lane_payload[w].ckpt     = write_entry[w].payload.ckpt;
      lane_payload[w].lat      = lat_class(write_entry[w].payload.uop.fu);
      lane_payload[w].serial   = is_serializing(write_entry[w].payload.uop.fu);
      for (int port = 0; port < NumPorts; port++) begin
        lane_payload[w].port_ok[port] = port_takes(bank, 2'(port), write_entry[w].payload.uop.fu);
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

    for (int e = 0; e < Entries; e++) begin
      logic pending;

      // Own load bit
      if (own_valid_q[e] && clear[own_bit_q[e]]) begin
        own_valid_d[e] = 1'b0;
      end
      if (grant[0][e] && is_load_bank) begin
        own_valid_d[e] = 1'b1;
        own_bit_d[e]   = bit_id[0];
      end
      if (grant[1][e] && is_load_bank) begin
        own_valid_d[e] = 1'b1;
        own_bit_d[e]   = bit_id[1];
      end

      // A selected entry stays while any of its poison is pending
      pending = own_valid_d[e] || |(poison_union[e] & ~clear);
      if (selected[e]) begin
        issued_d[e] = 1'b1;
      end
      if ((selected[e] || issued_q[e]) && !pending) begin
        valid_d[e]  = 1'b0;
        issued_d[e] = 1'b0;
      end

      if (squash[e]) begin
        valid_d[e]     = 1'b0;
        issued_d[e]    = 1'b0;
        own_valid_d[e] = 1'b0;
      end

      if (written[e]) begin
        valid_d[e]     = 1'b1;
        issued_d[e]    = 1'b0;
        own_valid_d[e] = 1'b0;
      end
    end
  end

  always_ff @(posedge bank_clk) begin
    if (!rst_n) begin
      valid_q     <= '0;
      issued_q    <= '0;
      own_valid_q <= '0;
    end else begin
      valid_q     <= valid_d;
      issued_q    <= issued_d;
      own_valid_q <= own_valid_d;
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
        for (int other = 0; other < Entries; other++) begin
          if (written[other]) begin
            older_q[e][other] <= 1'b0;
          end
        end
        if (written[e]) begin
          older_q[e] <= valid_q | lower_lanes[lane_of[e]];
        end
      end
    end
  end

  // ===========================================================================
  // Operands
  // ===========================================================================

  // A comparator is enabled only for a waiting operand of a valid entry
  always_ff @(posedge bank_clk) begin
    for (int e = 0; e < Entries; e++) begin
      for (int s = 0; s < NumSrcs; s++) begin
        if (written[e]) begin
          ready_q[e][s]  <= write_entry[lane_of[e]].src_ready[s];
          poison_q[e][s] <= write_entry[lane_of[e]].src_poison[s];
        end else if (valid_q[e] && payload_q[e].src_tag[s].valid && !ready_q[e][s]) begin
          for (int b = 0; b < NumWakeBuses; b++) begin
            if (wake_valid[b] && wake_tag[b] == payload_q[e].src_tag[s].tag) begin
              ready_q[e][s]  <= 1'b1;
              poison_q[e][s] <= wake_poison[b];
            end
          end
        end else begin
          if (|(poison_q[e][s] & cancel)) begin
            ready_q[e][s] <= 1'b0;
          end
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
        payload_q[e] <= lane_payload[lane_of[e]];
      end
    end
  end

  // ===========================================================================
  // Occupancy and comparators
  // ===========================================================================

  always_comb begin
    count   = '0;
    waiting = '0;
    for (int e = 0; e < Entries; e++) begin
      if (valid_q[e]) begin
        count[payload_q[e].thread] = count[payload_q[e].thread] + BankIndexWidth'(1);
        for (int s = 0; s < NumSrcs; s++) begin
          if (payload_q[e].src_tag[s].valid && !ready_q[e][s]) begin
            waiting[payload_q[e].thread][payload_q[e].src_tag[s].tag.fp] =
                waiting[payload_q[e].thread][payload_q[e].src_tag[s].tag.fp] + 7'd1;
          end
        end
      end
    end
  end

endmodule
