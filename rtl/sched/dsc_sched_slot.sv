// =============================================================================
// dsc_sched_slot.sv : bank write slots and age matrix
// =============================================================================

module dsc_sched_slot
  import dsc_pkg::*;
#(
    parameter int Entries = BankEntries
) (
    input logic clk,
    input logic rst_n,

    input logic [    Entries-1:0] valid_q,
    input logic [BundleWidth-1:0] write_valid,

    output logic [    Entries-1:0][BundleWidth-1:0] rank_hit,
    output logic [BundleWidth-1:0][BundleWidth-1:0] rank_lane,
    output logic [    Entries-1:0]                  written,
    output logic [    Entries-1:0][    Entries-1:0] older_q
);

  // ===========================================================================
  // Write slots
  // ===========================================================================

  // The lane of rank r takes the free entry of rank r. The entry side comes from the
  // valid flops alone, so the late write valids only pick a lane for each rank.
  logic [    Entries-1:0]      free;
  logic [    Entries-1:0][4:0] free_rank;
  logic [BundleWidth-1:0]      rank_taken;

  assign free = ~valid_q;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      logic [Entries-1:0] below;
      below = '0;
      for (int f = 0; f < e; f++) begin
        below[f] = free[f];
      end
      free_rank[e] = 5'($countones(below));
      for (int r = 0; r < BundleWidth; r++) begin
        rank_hit[e][r] = free[e] && free_rank[e] == 5'(r);
      end
    end
  end

  always_comb begin
    logic [2:0] count;
    count     = '0;
    rank_lane = '0;
    for (int w = 0; w < BundleWidth; w++) begin
      for (int r = 0; r < BundleWidth; r++) begin
        rank_lane[r][w] = write_valid[w] && count == 3'(r);
      end
      count = count + 3'(write_valid[w]);
    end
    for (int r = 0; r < BundleWidth; r++) begin
      rank_taken[r] = |rank_lane[r];
    end
    for (int e = 0; e < Entries; e++) begin
      written[e] = |(rank_hit[e] & rank_taken);
    end
  end

  // ===========================================================================
  // Age matrix
  // ===========================================================================

  // A new entry is younger than every entry held and than the lower lanes of its bundle.
  // Those lanes took exactly the free entries below it, so its row is read from the valid
  // flops and only the write enable is late.
  logic [Entries-1:0][Entries-1:0] new_row;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      for (int other = 0; other < Entries; other++) begin
        new_row[e][other] = valid_q[other] || (other < e && free[other]);
      end
    end
  end

  always_ff @(posedge clk) begin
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
          older_q[e] <= new_row[e];
        end
      end
    end
  end

endmodule
