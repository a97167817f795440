// =============================================================================
// dsc_sched_port.sv : issue port reservations and delayed broadcast
// =============================================================================

module dsc_sched_port
  import dsc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Uop selected on this port this cycle
    input logic       select_valid,
    input logic       select_wake,
    input logic       select_cancel,
    input lat_class_e select_class,
    input thread_t    select_thread,
    input age_t       select_age,
    input ptag_ref_t  select_dst,
    input poison_t    select_poison,

    // Poison and flush acting this cycle, and the bit and cancel of each load port's outcome
    input poison_t                    clear,
    input poison_t                    cancel,
    input poison_t [NumLoadPorts-1:0] outcome_bit,
    input logic    [NumLoadPorts-1:0] outcome_cancel,
    input logic    [  NumThreads-1:0] flush_valid,
    input logic    [  NumThreads-1:0] flush_all,
    input age_t    [  NumThreads-1:0] flush_age,

    // Classes whose result cycle is already taken
    output logic [NumLatClasses-1:0] class_busy,

    // Broadcast bus of this port
    output logic    bus_valid,
    output logic    bus_wake,
    output ptag_t   bus_tag,
    output poison_t bus_poison,
    output logic    bus_cancel
);

  // ===========================================================================
  // Offsets
  // ===========================================================================

  localparam int PendDepth = LatFpu - 1;

  typedef struct packed {
    logic    valid;
    thread_t thread;
    age_t    age;
    ptag_t   tag;
    poison_t poison;
  } pending_t;

  logic [ReserveDepth-1:0] bcast_busy_q;
  logic [ReserveDepth-1:0] comp_busy_q;
  logic [ReserveDepth-1:0] bcast_busy_d;
  logic [ReserveDepth-1:0] comp_busy_d;

  pending_t [PendDepth-1:0] pend_q;
  pending_t [PendDepth-1:0] pend_d;

  int select_bcast;
  int select_comp;

  assign select_bcast = bcast_offset(select_class);
  assign select_comp  = comp_offset(select_class);

  // ===========================================================================
  // Select mask
  // ===========================================================================

  // Late uops use neither the bus nor the port's completion lane. Each class's mask is kept
  // in a flop of its own, formed from the next reservations, so that the requests of every
  // entry start at a flop with no OR of the two reservations ahead of them.
  logic [NumLatClasses-1:0] class_busy_d;

  always_comb begin
    for (int lat = 0; lat < NumLatClasses; lat++) begin
      if (lat_class_e'(lat) == LatClassLate) begin
        class_busy_d[lat] = 1'b0;
      end else begin
        class_busy_d[lat] = bcast_busy_d[bcast_offset(lat_class_e'(lat))] ||
            comp_busy_d[comp_offset(lat_class_e'(lat))];
      end
    end
  end

  // ===========================================================================
  // Reservations
  // ===========================================================================

  always_comb begin
    bcast_busy_d = bcast_busy_q >> 1;
    comp_busy_d  = comp_busy_q >> 1;
    if (select_valid && select_class != LatClassLate) begin
      if (select_bcast > 0) begin
        bcast_busy_d[select_bcast-1] = 1'b1;
      end
      comp_busy_d[select_comp-1] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bcast_busy_q <= '0;
      comp_busy_q  <= '0;
      class_busy   <= '0;
    end else begin
      bcast_busy_q <= bcast_busy_d;
      comp_busy_q  <= comp_busy_d;
      class_busy   <= class_busy_d;
    end
  end

  // ===========================================================================
  // Delayed broadcasts
  // ===========================================================================

  logic [PendDepth-1:0] pend_squashed;
  logic [PendDepth-1:0] pend_squashed_next;

  always_comb begin
    for (int slot = 0; slot < PendDepth; slot++) begin
      thread_t thread;
      thread = pend_q[slot].thread;
      pend_squashed[slot] = flush_valid[thread] &&
          (flush_all[thread] || age_at_or_younger(pend_q[slot].age, flush_age[thread]));
    end
    pend_squashed_next = {1'b0, pend_squashed[PendDepth-1:1]};
  end

  // A pending broadcast dies with its uop on a cancel or a squash
  always_comb begin
    pend_d = '0;
    for (int slot = 1; slot < PendDepth; slot++) begin
      pend_d[slot-1] = pend_q[slot];
    end
    for (int slot = 0; slot < PendDepth; slot++) begin
      if (|(pend_d[slot].poison & cancel) || pend_squashed_next[slot]) begin
        pend_d[slot].valid = 1'b0;
      end
      pend_d[slot].poison = pend_d[slot].poison & ~clear;
    end
    if (select_valid && select_class != LatClassLate && select_bcast > 0 && select_dst.valid) begin
      pend_d[select_bcast-1].valid  = 1'b1;
      pend_d[select_bcast-1].thread = select_thread;
      pend_d[select_bcast-1].age    = select_age;
      pend_d[select_bcast-1].tag    = select_dst.tag;
      pend_d[select_bcast-1].poison = select_poison & ~clear;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pend_q <= '0;
    end else begin
      pend_q <= pend_d;
    end
  end

  // ===========================================================================
  // Bus
  // ===========================================================================

  // A pending broadcast due now holds the port's bus cycle, so no single-cycle uop is
  // selected with it. The tag and poison are therefore chosen by the pending slot's flop,
  // and the select's late valid (select_wake) gates the bus alone. The banks' comparators
  // take the bus without the squash of its cycle (bus_wake), which keeps the flush off the
  // wakeup. Every reader of a squashed uop's tag is squashed in the same cycle, so only the
  // bus that leaves the scheduler is killed.
  logic                    pend_live;
  logic [NumLoadPorts-1:0] pend_depends;

  assign pend_live = pend_q[0].valid && !(|(pend_q[0].poison & cancel));

  always_comb begin
    for (int p = 0; p < NumLoadPorts; p++) begin
      pend_depends[p] = |(pend_q[0].poison & ~clear & outcome_bit[p]);
    end
  end

  always_comb begin
    if (pend_q[0].valid) begin
      bus_valid  = pend_live && !pend_squashed[0];
      bus_wake   = pend_live;
      bus_tag    = pend_q[0].tag;
      bus_poison = pend_q[0].poison & ~clear;
      bus_cancel = |(pend_depends & outcome_cancel);
    end else begin
      bus_valid  = select_wake;
      bus_wake   = select_wake;
      bus_tag    = select_dst.tag;
      bus_poison = select_poison;
      bus_cancel = select_cancel;
    end
  end

endmodule
