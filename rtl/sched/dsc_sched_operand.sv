// =============================================================================
// dsc_sched_operand.sv : bank operands and wakeup comparators
// =============================================================================

module dsc_sched_operand
  import dsc_pkg::*;
#(
    parameter int Entries = BankEntries
) (
    input logic clk,

    // Entries and their sources
    input logic      [Entries-1:0]              valid_q,
    input ptag_ref_t [Entries-1:0][NumSrcs-1:0] src_tag,
    input ptag_ref_t [Entries-1:0]              dst_tag,

    // Dispatch writes
    input logic         [Entries-1:0] written,
    input sched_write_t [Entries-1:0] entry_write,

    // Wake buses, the port buses' poison of the previous cycle, and the masks of this cycle
    input logic    [ NumWakeBuses-1:0] wake_valid,
    input ptag_t   [ NumWakeBuses-1:0] wake_tag,
    input poison_t [NumIssuePorts-1:0] wake_poison_q,
    input poison_t                     clear,
    input poison_t                     cancel,

    output logic    [Entries-1:0][NumSrcs-1:0] ready_q,
    output poison_t [Entries-1:0][NumSrcs-1:0] poison_q,
    output logic    [Entries-1:0]              all_ready,
    output poison_t [Entries-1:0]              poison_union,
    output logic    [Entries-1:0]              cancel_hit,
    output logic    [Entries-1:0]              filled
);

  // ===========================================================================
  // Poison caught from a broadcast
  // ===========================================================================

  // An operand woken by a port bus is ready at once, but the bus poison is merged into
  // its poison register a cycle later. This keeps the bus poison out of the wakeup and
  // select loop. Until the merge the operand's poison is read through the bus flops.
  logic    [      Entries-1:0][NumSrcs-1:0][NumIssuePorts-1:0] catch_q;
  poison_t [      Entries-1:0][NumSrcs-1:0]                    caught;
  logic    [NumIssuePorts-1:0]                                 bus_cancel;

  always_comb begin
    for (int b = 0; b < NumIssuePorts; b++) begin
      bus_cancel[b] = |(wake_poison_q[b] & cancel);
    end
    for (int e = 0; e < Entries; e++) begin
      for (int s = 0; s < NumSrcs; s++) begin
        caught[e][s] = '0;
        for (int b = 0; b < NumIssuePorts; b++) begin
          caught[e][s] = caught[e][s] | ({PoisonWidth{catch_q[e][s][b]}} & wake_poison_q[b]);
        end
      end
    end
  end

  // ===========================================================================
  // Comparators
  // ===========================================================================

  // A cancel acts before the cycle's broadcasts, as in the ready table
  logic [Entries-1:0][NumSrcs-1:0] poison_cancel;
  logic [Entries-1:0][NumSrcs-1:0] operand_cancel;
  logic [Entries-1:0][NumSrcs-1:0] operand_hit;
  logic [Entries-1:0][NumSrcs-1:0][NumIssuePorts-1:0] port_hit;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      for (int s = 0; s < NumSrcs; s++) begin
        poison_cancel[e][s]  = |(poison_q[e][s] & cancel) || |(catch_q[e][s] & bus_cancel);
        operand_cancel[e][s] = ready_q[e][s] && poison_cancel[e][s];
      end
    end
  end

  // A comparator is enabled only for a present operand of a valid entry that waits, or
  // that is cancelled in this cycle, since a broadcast wins over a cancel of its tag
  logic [Entries-1:0][NumSrcs-1:0] compare_enable;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      for (int s = 0; s < NumSrcs; s++) begin
        compare_enable[e][s] = valid_q[e] && src_tag[e][s].valid
            && (!ready_q[e][s] || operand_cancel[e][s]);
        operand_hit[e][s] = 1'b0;
        port_hit[e][s] = '0;
        for (int b = 0; b < NumWakeBuses; b++) begin
          if (compare_enable[e][s] && wake_valid[b] && wake_tag[b] == src_tag[e][s].tag) begin
            operand_hit[e][s] = 1'b1;
            if (b < NumIssuePorts) begin
              port_hit[e][s][b] = 1'b1;
            end
          end
        end
      end
    end
  end

  // ===========================================================================
  // Operand state
  // ===========================================================================

  // The poison register never waits on a comparator. A waiting operand holds no poison,
  // so a wakeup leaves it at zero, and a cancel clears it also when the same cycle's
  // broadcast wakes the operand again. Only the ready bit and the caught bus take the
  // comparators, and an entry being written is empty, so no comparator of it hits.
  always_ff @(posedge clk) begin
    for (int e = 0; e < Entries; e++) begin
      for (int s = 0; s < NumSrcs; s++) begin
        catch_q[e][s] <= port_hit[e][s];
        if (written[e]) begin
          ready_q[e][s]  <= entry_write[e].src_ready[s];
          poison_q[e][s] <= entry_write[e].src_poison[s];
        end else if (operand_cancel[e][s]) begin
          ready_q[e][s]  <= operand_hit[e][s];
          poison_q[e][s] <= '0;
        end else begin
          ready_q[e][s]  <= ready_q[e][s] || operand_hit[e][s];
          poison_q[e][s] <= (poison_q[e][s] | caught[e][s]) & ~clear;
        end
      end
    end
  end

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      all_ready[e]    = &ready_q[e];
      poison_union[e] = '0;
      cancel_hit[e]   = 1'b0;
      for (int s = 0; s < NumSrcs; s++) begin
        poison_union[e] = poison_union[e] | poison_q[e][s] | caught[e][s];
        cancel_hit[e]   = cancel_hit[e] || poison_cancel[e][s];
      end
    end
  end

  // ===========================================================================
  // Fill of a missed load
  // ===========================================================================

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      filled[e] = 1'b0;
      for (int lane = 0; lane < NumLateLanes; lane++) begin
        if (wake_valid[NumIssuePorts+lane] && wake_tag[NumIssuePorts+lane] == dst_tag[e].tag) begin
          filled[e] = 1'b1;
        end
      end
    end
  end

endmodule
