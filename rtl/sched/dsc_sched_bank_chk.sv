// =============================================================================
// dsc_sched_bank_chk.sv : bank select, age order and progress assertions
// =============================================================================

module dsc_sched_bank_chk
  import dsc_pkg::*;
#(
    parameter int Entries = BankEntries
) (
    input logic clk,
    input logic rst_n,

    input logic    [   Entries-1:0]              valid_q,
    input logic    [   Entries-1:0]              issued_q,
    input logic    [   Entries-1:0]              own_valid_q,
    input logic    [   Entries-1:0][Entries-1:0] older_q,
    input logic    [           2:0][Entries-1:0] request,
    input logic    [           2:0][Entries-1:0] grant,
    input logic    [   Entries-1:0]              written,
    input logic    [   Entries-1:0]              all_ready,
    input logic    [   Entries-1:0]              serial_ok,
    input logic    [   Entries-1:0]              squash,
    input poison_t [   Entries-1:0]              poison_union,
    input poison_t                               cancel,
    input logic    [NumThreads-1:0]              demote
);

  // Longest wait of a ready entry under oldest-first select
  localparam int ReadyWaitLimit = 2 * BankEntries;

  // ===========================================================================
  // Select
  // ===========================================================================

  for (genvar port = 0; port < 3; port++) begin : g_port
    a_grant_onehot :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(grant[port]))
    else $error("port %0d granted more than one entry", port);

    a_grant_requested :
    assert property (@(posedge clk) disable iff (!rst_n) (grant[port] & ~request[port]) == '0)
    else $error("port %0d granted an entry that did not request", port);
  end

  a_grant_distinct :
  assert property (@(posedge clk) disable iff (!rst_n)
      (grant[0] & grant[1]) == '0 && (grant[0] & grant[2]) == '0 && (grant[1] & grant[2]) == '0)
  else $error("one entry granted on two ports");

  a_write_free :
  assert property (@(posedge clk) disable iff (!rst_n) (written & valid_q) == '0)
  else $error("write into a valid entry");

  // ===========================================================================
  // Age order
  // ===========================================================================

  // Between two valid entries exactly one is older
  logic order_ok;

  always_comb begin
    order_ok = 1'b1;
    for (int e = 0; e < Entries; e++) begin
      if (valid_q[e] && older_q[e][e]) begin
        order_ok = 1'b0;
      end
      for (int f = e + 1; f < Entries; f++) begin
        if (valid_q[e] && valid_q[f] && (older_q[e][f] == older_q[f][e])) begin
          order_ok = 1'b0;
        end
      end
    end
  end

  a_age_order :
  assert property (@(posedge clk) disable iff (!rst_n) order_ok)
  else $error("age matrix is not a total order of the valid entries");

  // ===========================================================================
  // Held entries
  // ===========================================================================

  for (genvar e = 0; e < Entries; e++) begin : g_entry
    a_held_has_poison :
    assert property (@(posedge clk) disable iff (!rst_n)
        valid_q[e] && issued_q[e] |-> own_valid_q[e] || poison_union[e] != '0)
    else $error("entry %0d held after select with no poison pending", e);

    a_cancel_unsupported :
    assert property (@(posedge clk) disable iff (!rst_n)
        !(valid_q[e] && issued_q[e] && |(poison_union[e] & cancel)))
    else $error("cancel of a selected uop: not yet supported");

    // A ready entry is selected within the window while no thread is demoted
    int unsigned wait_q;
    logic        waiting;

    assign waiting = valid_q[e] && !issued_q[e] && all_ready[e] && serial_ok[e] && !squash[e]
        && demote == '0 && cancel == '0;

    always_ff @(posedge clk) begin
      if (!rst_n || !waiting || grant[0][e] || grant[1][e] || grant[2][e]) begin
        wait_q <= 0;
      end else begin
        wait_q <= wait_q + 1;
      end
    end

    a_ready_progress :
    assert property (@(posedge clk) disable iff (!rst_n) wait_q < ReadyWaitLimit)
    else $error("entry %0d ready for %0d cycles without select", e, ReadyWaitLimit);
  end

endmodule

bind dsc_sched_bank dsc_sched_bank_chk #(
    .Entries(Entries)
) u_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .valid_q     (valid_q),
    .issued_q    (issued_q),
    .own_valid_q (own_valid_q),
    .older_q     (older_q),
    .request     (request),
    .grant       (grant),
    .written     (written),
    .all_ready   (all_ready),
    .serial_ok   (serial_ok),
    .squash      (squash),
    .poison_union(poison_union),
    .cancel      (cancel),
    .demote      (demote)
);
