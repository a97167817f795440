// =============================================================================
// dsc_sched_formal_chk.sv : bank issue, free and reissue bound
// =============================================================================

// The proof reads a clocked assertion of one expression only, so under FORMAL
// an implication is written out as its Boolean equivalent
`ifdef FORMAL
`define DSC_SCHED_ASSERT(name, ante, cons) \
  name : assert property (@(posedge clk) !rst_n || !(ante) || (cons));
`define DSC_SCHED_ASSUME(name, ante, cons) \
  name : assume property (@(posedge clk) !rst_n || !(ante) || (cons));
`else
`define DSC_SCHED_ASSERT(name, ante, cons) \
  name : assert property (@(posedge clk) disable iff (!rst_n) (ante) |-> (cons));
`define DSC_SCHED_ASSUME(name, ante, cons) \
  name : assert property (@(posedge clk) disable iff (!rst_n) (ante) |-> (cons));
`endif

module dsc_sched_formal_chk
  import dsc_pkg::*;
#(
    parameter int Entries = BankEntries
) (
    input logic clk,
    input logic rst_n,

    // Ports
    input logic         [             1:0]                     bank,
    input logic         [  NumThreads-1:0][BankIndexWidth-1:0] count,
    input logic         [NumLoadPorts-1:0]                     bit_ready,
    input logic         [   BundleWidth:0][   BundleWidth-1:0] ahead_option,
    input logic         [   BundleWidth:0]                     ahead_pick,
    input logic         [ BundleWidth-1:0]                     write_valid,
    input sched_write_t [ BundleWidth-1:0]                     write_entry,
    input sched_entry_t [ BundleWidth-1:0]                     lane_payload,

    // Entry state
    input logic    [Entries-1:0]                  valid_q,
    input logic    [Entries-1:0]                  issued_q,
    input logic    [Entries-1:0][    Entries-1:0] older_q,
    input logic    [Entries-1:0]                  valid_kept,
    input logic    [Entries-1:0][BundleWidth-1:0] entry_lane_q,
    input logic    [Entries-1:0]                  given_q,
    input logic    [Entries-1:0]                  written,
    input logic    [Entries-1:0]                  candidate,
    input logic    [Entries-1:0]                  selected,
    input logic    [Entries-1:0]                  cancel_hit,
    input logic    [Entries-1:0]                  replay_now,
    input logic    [Entries-1:0]                  squash,
    input logic    [Entries-1:0]                  demoted,
    input poison_t                                cancel,

    input sched_entry_t [Entries-1:0] payload_q
);

  localparam int WaitWidth = $clog2(ReissueBound + 2);

  logic [Entries-1:0] freed;
  logic [Entries-1:0] recalled;
  logic [Entries-1:0] is_load;

  assign freed    = valid_q & ~valid_kept;
  assign recalled = (cancel_hit | replay_now) & valid_q;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      is_load[e] = payload_q[e].uop.fu == FuLoad;
    end
  end

  // ===========================================================================
  // Issue once between cancels
  // ===========================================================================

  logic [Entries-1:0] issued_once_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued_once_q <= '0;
    end else begin
      for (int e = 0; e < Entries; e++) begin
        if (written[e] || freed[e]) begin
          issued_once_q[e] <= 1'b0;
        end else if (selected[e]) begin
          issued_once_q[e] <= 1'b1;
        end else if (recalled[e]) begin
          issued_once_q[e] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Free once per write
  // ===========================================================================

  logic [Entries-1:0] held_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      held_q <= (held_q & ~freed) | written;
    end
  end

  // ===========================================================================
  // Reissue window
  // ===========================================================================

  // A load candidate with no free poison bit on either load port requests
  // nothing, so such a cycle is not counted
  logic [Entries-1:0]                recall_open_q;
  logic [Entries-1:0]                counted;
  logic [Entries-1:0][WaitWidth-1:0] reissue_wait_q;
  logic [Entries-1:0][WaitWidth-1:0] reissue_wait;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      counted[e] = (recall_open_q[e] || recalled[e]) && candidate[e] && !demoted[e] && !squash[e]
          && !selected[e] && !(bank == 2'd2 && is_load[e] && bit_ready == '0);
      reissue_wait[e] = (cancel != '0) ? '0 : reissue_wait_q[e];
      if (counted[e] && reissue_wait[e] <= WaitWidth'(ReissueBound)) begin
        reissue_wait[e] = reissue_wait[e] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recall_open_q  <= '0;
      reissue_wait_q <= '0;
    end else begin
      for (int e = 0; e < Entries; e++) begin
        if (written[e] || freed[e] || squash[e] || selected[e]) begin
          recall_open_q[e]  <= 1'b0;
          reissue_wait_q[e] <= '0;
        end else begin
          recall_open_q[e]  <= recall_open_q[e] || recalled[e];
          reissue_wait_q[e] <= reissue_wait[e];
        end
      end
    end
  end

  // ===========================================================================
  // Dispatch rules
  // ===========================================================================

  // A bundle is of one thread. Its places are given in R3 from the counts, with the entries
  // of the bundle in D taken, and D writes only lanes that were given a place. Each uop goes
  // to a bank with a port for its unit.
  logic [ BundleWidth-1:0] write_thread;
  logic [ BundleWidth-1:0] write_port_ok;
  logic [ BundleWidth-1:0] ahead_lanes;
  logic [ BundleWidth-1:0] lane_given;
  logic [BankIndexWidth:0] count_total;
  logic [             6:0] taken_total;

  assign count_total = (BankIndexWidth + 1)'(count[0]) + (BankIndexWidth + 1)'(count[1]);
  assign taken_total = 7'(count_total) + 7'($countones(given_q)) + 7'($countones(ahead_lanes));

  always_comb begin
    ahead_lanes = '0;
    lane_given  = '0;
    for (int k = 0; k <= BundleWidth; k++) begin
      ahead_lanes = ahead_lanes | ({BundleWidth{ahead_pick[k]}} & ahead_option[k]);
    end
    for (int e = 0; e < Entries; e++) begin
      lane_given = lane_given | entry_lane_q[e];
    end
    for (int w = 0; w < BundleWidth; w++) begin
      write_thread[w]  = write_entry[w].payload.thread;
      write_port_ok[w] = lane_payload[w].port_ok != '0;
    end
  end

  `DSC_SCHED_ASSUME(m_write_one_thread, 1'b1,
                    (write_valid & write_thread) == '0 || (write_valid & ~write_thread) == '0)
  `DSC_SCHED_ASSUME(m_pick_one, 1'b1, (ahead_pick & (ahead_pick - 1'b1)) == '0)
  `DSC_SCHED_ASSUME(m_ahead_fits, ahead_lanes != '0, taken_total <= 7'(Entries))
  `DSC_SCHED_ASSUME(m_write_given, 1'b1, (write_valid & ~lane_given) == '0)
  `DSC_SCHED_ASSUME(m_write_steered, 1'b1, (write_valid & ~write_port_ok) == '0)

  // ===========================================================================
  // Properties
  // ===========================================================================

  for (genvar e = 0; e < Entries; e++) begin : g_entry
    `DSC_SCHED_ASSERT(a_issue_once, selected[e] && issued_once_q[e], replay_now[e])
    `DSC_SCHED_ASSERT(a_free_held, freed[e], held_q[e])
    `DSC_SCHED_ASSERT(a_write_empty, written[e], !held_q[e])
    `DSC_SCHED_ASSERT(a_held_valid, 1'b1, held_q[e] == valid_q[e])
    `DSC_SCHED_ASSERT(a_reissue_bound, 1'b1, reissue_wait[e] <= WaitWidth'(ReissueBound))
    `DSC_SCHED_ASSERT(a_reissue_open, reissue_wait_q[e] != '0, recall_open_q[e])

    // Each counted cycle selects an older entry that had not issued since the last cancel,
    // so the wait plus the older entries still waiting never exceeds the bound
    `DSC_SCHED_ASSERT(a_reissue_budget, 1'b1, 32'(reissue_wait_q[e]) + $countones(
                      older_q[e] & valid_q & ~issued_q) <= ReissueBound)
  end

  `DSC_SCHED_ASSERT(a_count_held, 1'b1, count_total == (BankIndexWidth + 1)'($countones(held_q)))

  // ===========================================================================
  // Lemmas of the proof
  // ===========================================================================

  // The age matrix is a strict order of the held entries, transitive too, so
  // that select always finds a first requester
  logic order_strict;
  logic order_transitive;

  always_comb begin
    order_strict     = 1'b1;
    order_transitive = 1'b1;
    for (int e = 0; e < Entries; e++) begin
      if (valid_q[e] && older_q[e][e]) begin
        order_strict = 1'b0;
      end
      for (int f = 0; f < Entries; f++) begin
        if (e != f && valid_q[e] && valid_q[f] && older_q[e][f] == older_q[f][e]) begin
          order_strict = 1'b0;
        end
        for (int g = 0; g < Entries; g++) begin
          if (valid_q[e] && valid_q[f] && valid_q[g] && older_q[e][f] && older_q[f][g]
              && !older_q[e][g]) begin
            order_transitive = 1'b0;
          end
        end
      end
    end
  end

  `DSC_SCHED_ASSERT(a_order_strict, 1'b1, order_strict)
  `DSC_SCHED_ASSERT(a_order_transitive, 1'b1, order_transitive)
  `DSC_SCHED_ASSERT(a_issued_held, 1'b1, (issued_q & ~valid_q) == '0)
  `DSC_SCHED_ASSERT(a_issued_tracked, 1'b1, issued_once_q == issued_q)
  `DSC_SCHED_ASSERT(a_recall_held, 1'b1, (recall_open_q & ~valid_q) == '0)

  // Ports of each bank as the specification lists them
  function automatic logic [BankPorts-1:0] ports_of(logic [1:0] number, fu_e fu);
    case (number)
      2'd0:    return {1'b0, fu inside {FuAlu, FuDiv}, fu inside {FuAlu, FuMul}};
      2'd1:    return {1'b0, fu inside {FuAlu, FuBr, FuJal, FuJalr, FuCsr, FuSys}, fu == FuAlu};
      2'd2:    return {fu inside {FuStore, FuAmo}, fu == FuLoad, fu == FuLoad};
      default: return {1'b0, fu inside {FuFpu, FuFdiv}, fu == FuFpu};
    endcase
  endfunction

  for (genvar e = 0; e < Entries; e++) begin : g_payload
    `DSC_SCHED_ASSERT(a_held_has_port, valid_q[e], payload_q[e].port_ok != '0)
    `DSC_SCHED_ASSERT(a_held_ports, valid_q[e], payload_q[e].port_ok == ports_of(
                      bank, payload_q[e].uop.fu))
    `DSC_SCHED_ASSERT(a_held_class, valid_q[e], payload_q[e].lat == lat_class(payload_q[e].uop.fu
                      ) && payload_q[e].lat_onehot == NumLatClasses'(1 << payload_q[e].lat))
  end

endmodule

`undef DSC_SCHED_ASSERT

bind dsc_sched_bank dsc_sched_formal_chk #(
    .Entries(Entries)
) u_formal_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .bank        (bank),
    .count       (count),
    .bit_ready   (bit_ready),
    .ahead_option(ahead_option),
    .ahead_pick  (ahead_pick),
    .write_valid (write_valid),
    .write_entry (write_entry),
    .lane_payload(lane_payload),
    .valid_q     (valid_q),
    .issued_q    (issued_q),
    .older_q     (older_q),
    .valid_kept  (valid_kept),
    .entry_lane_q(entry_lane_q),
    .given_q     (given_q),
    .written     (written),
    .candidate   (u_select.candidate),
    .selected    (selected),
    .cancel_hit  (cancel_hit),
    .replay_now  (replay_now),
    .squash      (squash),
    .demoted     (demoted),
    .cancel      (cancel),
    .payload_q   (payload_q)
);
