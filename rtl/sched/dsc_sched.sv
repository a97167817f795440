// =============================================================================
// dsc_sched.sv : four scheduler banks and nine issue ports
// =============================================================================

module dsc_sched
  import dsc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    dsc_sched_if.sched  sched_if,
    dsc_wake_if.sched   wake_if,
    dsc_poison_if.sched poison_if,
    dsc_flush_if.unit   flush_if,
    dsc_event_if.sched  event_if,

    // Issue ports: I0 I1 I2 I3 LD0 LD1 ST FP0 FP1
    output logic   [NumIssuePorts-1:0] iss_valid,
    output issue_t [NumIssuePorts-1:0] iss,

    // Late wakeup
    input logic       [NumLateLanes-1:0] late_valid,
    input late_wake_t [NumLateLanes-1:0] late
);

  // ===========================================================================
  // Port map
  // ===========================================================================

  localparam int PortLd0 = 4;

  // First issue port of each bank
  function automatic int bank_port(int bank, int port);
    case (bank)
      0:       return port;
      1:       return 2 + port;
      2:       return 4 + port;
      default: return 7 + port;
    endcase
  endfunction

  function automatic int bank_ports(int bank);
    return (bank == 2) ? 3 : 2;
  endfunction

  // ===========================================================================
  // Banks
  // ===========================================================================

  logic       [NumIssuePorts-1:0][NumLatClasses-1:0]           class_busy;
  lat_class_e [NumIssuePorts-1:0]                              port_class;

  logic       [     NumBanks-1:0][   NumThreads-1:0][1:0][6:0] waiting;
  logic       [     NumBanks-1:0]                              bank_enable;

  logic       [ NumWakeBuses-1:0]                              bus_valid;
  logic       [ NumWakeBuses-1:0]                              bus_wake;
  ptag_t      [ NumWakeBuses-1:0]                              bus_tag;
  poison_t    [ NumWakeBuses-1:0]                              bus_poison;
  poison_t    [NumIssuePorts-1:0]                              bus_poison_q;
  logic       [NumIssuePorts-1:0]                              iss_wake;
  logic       [NumIssuePorts-1:0]                              iss_cancel;
  logic       [NumIssuePorts-1:0]                              bus_cancel;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    localparam int Ports = bank_ports(bank);

    logic       [  BundleWidth:0][BundleWidth-1:0]   ahead_option;
    logic       [  BundleWidth:0]                    ahead_pick;
    logic       [BundleWidth-1:0]                    write_valid;
    logic       [            2:0][NumLatClasses-1:0] busy;
    // Only bank 2 has a third port, so the others leave it unread
    // verilator lint_off UNUSEDSIGNAL
    logic       [            2:0]                    issue_valid;
    logic       [            2:0]                    issue_wake;
    logic       [            2:0]                    issue_cancel;
    issue_t     [            2:0]                    issue;
    lat_class_e [            2:0]                    issue_class;
    // verilator lint_on UNUSEDSIGNAL

    // Lanes of the bundle in R3 for each number k of ALU lanes in bank 0, which takes the
    // first k of them and bank 1 the rest
    always_comb begin
      for (int k = 0; k <= BundleWidth; k++) begin
        logic [2:0] alu_before;
        alu_before = '0;
        for (int w = 0; w < BundleWidth; w++) begin
          ahead_option[k][w] = sched_if.next_fixed[bank][w];
          if (bank == 0) begin
            ahead_option[k][w] = ahead_option[k][w] || (sched_if.next_alu[w] && alu_before < 3'(k));
          end
          if (bank == 1) begin
            ahead_option[k][w] = ahead_option[k][w] || (sched_if.next_alu[w] && alu_before >= 3'(k));
          end
          alu_before = alu_before + 3'(sched_if.next_alu[w]);
        end
      end
      ahead_pick = (bank < 2) ? sched_if.next_split : (BundleWidth + 1)'(1);
      for (int w = 0; w < BundleWidth; w++) begin
        write_valid[w] = sched_if.valid[w] && sched_if.bank[w] == 2'(bank);
      end
      busy = '0;
      for (int port = 0; port < Ports; port++) begin
        busy[port] = class_busy[bank_port(bank, port)];
      end
    end

    dsc_sched_bank u_bank (
        .clk           (clk),
        .rst_n         (rst_n),
        .bank          (2'(bank)),
        .ahead_option  (ahead_option),
        .ahead_pick    (ahead_pick),
        .write_valid   (write_valid),
        .write_entry   (sched_if.entry),
        .write_open    (sched_if.src_open),
        .wake_valid    (bus_wake),
        .wake_tag      (bus_tag),
        .wake_cancel   (bus_cancel),
        .wake_poison_q (bus_poison_q),
        .clear_next    (poison_if.clear_next),
        .demote_next   (poison_if.demote_next),
        .outcome_bit   (poison_if.outcome_bit),
        .outcome_cancel(poison_if.outcome_cancel),
        .outcome_miss  (poison_if.outcome_miss),
        .bit_ready     (poison_if.bit_ready),
        .bit_id        (poison_if.bit_id),
        .flush_valid   (flush_if.valid),
        .flush_all     (flush_if.all),
        .flush_age     (flush_if.age),
        .head_valid    (flush_if.oldest_valid),
        .head_age      (flush_if.oldest_age),
        .class_busy    (busy),
        .issue_valid   (issue_valid),
        .issue_wake    (issue_wake),
        .issue_cancel  (issue_cancel),
        .issue         (issue),
        .issue_class   (issue_class),
        .clock_enable  (bank_enable[bank]),
        .count         (sched_if.count[bank]),
        .waiting       (waiting[bank])
    );

    for (genvar port = 0; port < Ports; port++) begin : g_port
      assign iss_valid[bank_port(bank, port)]  = issue_valid[port];
      assign iss_wake[bank_port(bank, port)]   = issue_wake[port];
      assign iss_cancel[bank_port(bank, port)] = issue_cancel[port];
      assign iss[bank_port(bank, port)]        = issue[port];
      assign port_class[bank_port(bank, port)] = issue_class[port];
    end
  end

  // ===========================================================================
  // Port reservations and buses
  // ===========================================================================

  for (genvar port = 0; port < NumIssuePorts; port++) begin : g_port
    dsc_sched_port u_port (
        .clk(clk),
        .rst_n(rst_n),
        .select_valid(iss_valid[port]),
        .select_wake(iss_wake[port]),
        .select_cancel(iss_cancel[port]),
        .select_class(port_class[port]),
        .select_thread(iss[port].thread),
        .select_age(iss[port].age),
        .select_dst(iss[port].dst_tag),
        .select_poison(bus_poison_of(
            iss[port].poison, port >= PortLd0 && port < PortLd0 + NumLoadPorts, iss[port].load_bit
        )),
        .clear(poison_if.clear),
        .cancel(poison_if.cancel),
        .outcome_bit(poison_if.outcome_bit),
        .outcome_cancel(poison_if.outcome_cancel),
        .flush_valid(flush_if.valid),
        .flush_all(flush_if.all),
        .flush_age(flush_if.age),
        .class_busy(class_busy[port]),
        .bus_valid(bus_valid[port]),
        .bus_wake(bus_wake[port]),
        .bus_tag(bus_tag[port]),
        .bus_poison(bus_poison[port]),
        .bus_cancel(bus_cancel[port])
    );
  end

  // A load broadcasts its own bit on top of its sources' poison. The bit is added for every
  // uop of a load port, without the squash of the issue valid, because the port keeps the
  // poison only for a valid select and a load never drives the bus in its select cycle.
  function automatic poison_t bus_poison_of(poison_t poison, logic load, poison_id_t load_bit);
    poison_t own;
    own = '0;
    if (load) begin
      own[load_bit] = 1'b1;
    end
    return poison | own;
  endfunction

  // Late lanes, dropped in the cycle their uop is squashed. The banks take them without the
  // squash, as they take the port buses.
  for (genvar lane = 0; lane < NumLateLanes; lane++) begin : g_late
    logic squashed;

    assign squashed = flush_if.valid[late[lane].thread] && (flush_if.all[late[lane].thread]
        || age_at_or_younger(
        late[lane].age, flush_if.age[late[lane].thread]
    ));

    assign bus_valid[NumIssuePorts+lane] = late_valid[lane] && !squashed;
    assign bus_wake[NumIssuePorts+lane] = late_valid[lane];
    assign bus_tag[NumIssuePorts+lane] = late[lane].tag;
    assign bus_poison[NumIssuePorts+lane] = '0;
  end

  // Port bus poison for the banks' operands, which merge it a cycle after the wakeup
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bus_poison_q <= '0;
    end else begin
      bus_poison_q <= bus_poison[NumIssuePorts-1:0];
    end
  end

  // The banks take the buses without the reset gate, because rst_n clears every
  // entry that could act on them
  assign wake_if.valid  = bus_valid & {NumWakeBuses{rst_n}};
  assign wake_if.tag    = bus_tag;
  assign wake_if.poison = bus_poison;

  // ===========================================================================
  // Load select to replay
  // ===========================================================================

  always_comb begin
    for (int port = 0; port < NumLoadPorts; port++) begin
      poison_if.load_select[port] = iss_valid[PortLd0+port];
      poison_if.load_thread[port] = iss[PortLd0+port].thread;
      poison_if.load_age[port]    = iss[PortLd0+port].age;
      poison_if.load_poison[port] = iss[PortLd0+port].poison;
    end
  end

  // ===========================================================================
  // Enabled comparators
  // ===========================================================================

  // Waiting operands of a class compare while a bus of that class is driven
  logic [           1:0]           class_active_q;
  logic [NumThreads-1:0][1:0][8:0] waiting_q;
  logic [           1:0]           class_active;

  always_comb begin
    class_active = '0;
    for (int b = 0; b < NumWakeBuses; b++) begin
      if (bus_valid[b]) begin
        class_active[bus_tag[b].fp] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      class_active_q <= '0;
      waiting_q      <= '0;
    end else begin
      class_active_q <= class_active;
      for (int thread = 0; thread < NumThreads; thread++) begin
        for (int fp = 0; fp < 2; fp++) begin
          waiting_q[thread][fp] <= 9'(waiting[0][thread][fp]) + 9'(waiting[1][thread][fp])
              + 9'(waiting[2][thread][fp]) + 9'(waiting[3][thread][fp]);
        end
      end
    end
  end

  // The bank enables depend on this cycle's dispatch, so the event is registered here
  // to keep the dispatch inputs off the event outputs
  logic [NumBanks-1:0] bank_gated_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bank_gated_q <= '0;
    end else begin
      bank_gated_q <= ~bank_enable;
    end
  end

  assign event_if.bank_gated = bank_gated_q;

  always_comb begin
    for (int thread = 0; thread < NumThreads; thread++) begin
      event_if.comparators[thread] = (class_active_q[0] ? waiting_q[thread][0] : 9'd0)
          + (class_active_q[1] ? waiting_q[thread][1] : 9'd0);
    end
  end

endmodule
