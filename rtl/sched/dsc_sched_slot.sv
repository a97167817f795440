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

    output logic [Entries-1:0][BundleWidth-1:0] write_hit,
    output logic [Entries-1:0]                  written,
    output logic [Entries-1:0][    Entries-1:0] older_q
);

  // ===========================================================================
  // Write slots
  // ===========================================================================

  // Lane w takes the free entry whose count of lower free entries equals w's rank
  logic [    Entries-1:0]      free;
  logic [    Entries-1:0][4:0] free_rank;
  logic [BundleWidth-1:0][2:0] lane_rank;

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
      written[e] = |write_hit[e];
    end
  end

  // ===========================================================================
  // Age matrix
  // ===========================================================================

  logic [BundleWidth-1:0][Entries-1:0] lower_lanes;

  always_comb begin
    for (int w = 0; w < BundleWidth; w++) begin
      lower_lanes[w] = '0;
      for (int lower = 0; lower < w; lower++) begin
        for (int e = 0; e < Entries; e++) begin
          lower_lanes[w][e] = lower_lanes[w][e] || write_hit[e][lower];
        end
      end
    end
  end

  // A new entry is younger than every entry held and than lower lanes of its bundle
  always_ff @(posedge clk) begin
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

endmodule
