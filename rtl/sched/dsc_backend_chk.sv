// =============================================================================
// dsc_backend_chk.sv : resolution timing and dispatch bus reads
// =============================================================================

module dsc_backend_chk
  import dsc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic     [NumIssuePorts-1:0] iss_valid,
    input issue_t   [NumIssuePorts-1:0] iss,
    input poison_t                      poison_clear,
    input poison_t                      poison_cancel,
    input logic     [   NumThreads-1:0] res_valid,
    input resolve_t [   NumThreads-1:0] res,

    // Dispatch writes, their open sources and the wake buses
    input logic         [ BundleWidth-1:0]              write_valid,
    input sched_write_t [ BundleWidth-1:0]              write_entry,
    input logic         [ BundleWidth-1:0][NumSrcs-1:0] write_open,
    input logic         [NumWakeBuses-1:0]              wake_valid,
    input ptag_t        [NumWakeBuses-1:0]              wake_tag
);

  // Control transfers issue on I3 only
  localparam int PortBranch = 3;

  // ===========================================================================
  // Select cycle of each control transfer
  // ===========================================================================

  longint unsigned cycle_q;
  longint unsigned select_q[NumThreads][1<<RobIdWidth];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cycle_q <= 0;
    end else begin
      cycle_q <= cycle_q + 1;
    end
  end

  always_ff @(posedge clk) begin
    if (rst_n && iss_valid[PortBranch] && is_control(iss[PortBranch].uop.fu)) begin
      select_q[iss[PortBranch].thread][iss[PortBranch].rob_id] <= cycle_q;
    end
  end

  // ===========================================================================
  // Reset
  // ===========================================================================

  a_poison_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |-> poison_clear == '0 && poison_cancel == '0)
  else $error("poison clear or cancel in reset");

  // ===========================================================================
  // Resolution
  // ===========================================================================

  // A resolution comes no earlier than ResolveMinLat cycles after its branch's select
  for (genvar thread = 0; thread < NumThreads; thread++) begin : g_thread
    a_resolve_min_latency :
    assert property (@(posedge clk) disable iff (!rst_n)
        res_valid[thread] |-> cycle_q - select_q[thread][res[thread].rob_id] >= 64'(ResolveMinLat))
    else $error("resolution of thread %0d earlier than the minimum latency", thread);
  end

  // ===========================================================================
  // Dispatch meeting a broadcast
  // ===========================================================================

  // The bank takes a port bus over the table read for a source that the bus wakes, and sets
  // the source's poison register from the table read without the bus compare. Both lose
  // nothing only while a tag on a port bus is busy in the table.
  for (genvar lane = 0; lane < BundleWidth; lane++) begin : g_lane
    for (genvar s = 0; s < NumSrcs; s++) begin : g_src
      logic on_port_bus;

      always_comb begin
        on_port_bus = 1'b0;
        for (int b = 0; b < NumIssuePorts; b++) begin
          on_port_bus = on_port_bus
              || (wake_valid[b] && wake_tag[b] == write_entry[lane].payload.src_tag[s].tag);
        end
      end

      a_bus_read_clean :
      assert property (@(posedge clk) disable iff (!rst_n)
          write_valid[lane] && write_open[lane][s] && on_port_bus
          |-> write_entry[lane].src_poison[s] == '0)
      else $error("lane %0d source %0d met a bus while its tag was ready with poison", lane, s);
    end
  end

endmodule

bind dsc_backend dsc_backend_chk u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .iss_valid    (iss_valid),
    .iss          (iss),
    .poison_clear (poison_clear),
    .poison_cancel(poison_cancel),
    .res_valid    (res_valid),
    .res          (res),
    .write_valid  (sched_if.valid),
    .write_entry  (sched_if.entry),
    .write_open   (sched_if.src_open),
    .wake_valid   (wake_if.valid),
    .wake_tag     (wake_if.tag)
);
