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
    input logic [  BundleWidth:0][BundleWidth-1:0] ahead_option,
    input logic [  BundleWidth:0]                  ahead_pick,
    input logic [BundleWidth-1:0] write_valid,

    output logic [Entries-1:0][BundleWidth-1:0] entry_lane_q,
    output logic [Entries-1:0]                  given_q,
    output logic [Entries-1:0]                  written,
    output logic [Entries-1:0][    Entries-1:0] older_q
);

  // ===========================================================================
  // Places of the bundle in R3
  // ===========================================================================

  // The lane of rank r in R3 takes the free entry of rank r, and the entries given to the
  // bundle in D count as taken until that bundle writes or is dropped
  localparam int Levels = $clog2(Entries);

  // A count of free entries, bit k set for at least k+1. Ranks past the bundle never place a
  // lane, so the count saturates there.
  typedef logic [BundleWidth-1:0] rank_therm_t;

  function automatic rank_therm_t therm_sum(rank_therm_t low, rank_therm_t high);
    rank_therm_t sum;
    for (int k = 0; k < BundleWidth; k++) begin
      sum[k] = low[k] | high[k];
      for (int i = 1; i <= k; i++) begin
        sum[k] = sum[k] | (low[i-1] & high[k-i]);
      end
    end
    return sum;
  endfunction

  logic        [    Entries-1:0]                  free;
  rank_therm_t [    Entries-1:0]                  free_below;
  logic        [    Entries-1:0][BundleWidth-1:0] rank_hit;
  logic        [BundleWidth-1:0][BundleWidth-1:0] rank_lane;
  logic        [    Entries-1:0][BundleWidth-1:0] entry_lane_d;

  assign free = ~valid_q & ~given_q;

  // Free entries below each entry, as a parallel prefix of saturating thermometers, so that
  // no adder chain sits on the loop from the given entries back to themselves
  always_comb begin
    rank_therm_t [Entries-1:0] prefix;
    for (int e = 0; e < Entries; e++) begin
      prefix[e] = rank_therm_t'(free[e]);
    end
    for (int level = 0; level < Levels; level++) begin
      for (int e = Entries - 1; e >= (1 << level); e--) begin
        prefix[e] = therm_sum(prefix[e-(1<<level)], prefix[e]);
      end
    end
    free_below[0] = '0;
    for (int e = 1; e < Entries; e++) begin
      free_below[e] = prefix[e-1];
    end
    for (int e = 0; e < Entries; e++) begin
      for (int r = 0; r < BundleWidth; r++) begin
        rank_hit[e][r] = free[e] && !free_below[e][r] && (r == 0 || free_below[e][r-1]);
      end
    end
  end

  // The places of every split are formed from early lane classes, and the late split picks one
  logic [BundleWidth:0][Entries-1:0][BundleWidth-1:0] option_lane;

  always_comb begin
    for (int k = 0; k <= BundleWidth; k++) begin
      logic [2:0] count;
      count     = '0;
      rank_lane = '0;
      for (int w = 0; w < BundleWidth; w++) begin
        for (int r = 0; r < BundleWidth; r++) begin
          rank_lane[r][w] = ahead_option[k][w] && count == 3'(r);
        end
        count = count + 3'(ahead_option[k][w]);
      end
      for (int e = 0; e < Entries; e++) begin
        option_lane[k][e] = '0;
        for (int r = 0; r < BundleWidth; r++) begin
          option_lane[k][e] = option_lane[k][e] | ({BundleWidth{rank_hit[e][r]}} & rank_lane[r]);
        end
      end
    end
    for (int e = 0; e < Entries; e++) begin
      entry_lane_d[e] = '0;
      for (int k = 0; k <= BundleWidth; k++) begin
        entry_lane_d[e] = entry_lane_d[e] | ({BundleWidth{ahead_pick[k]}} & option_lane[k][e]);
      end
    end
  end

  // The given entries have flops of their own, so that the free entries of the next places
  // do not wait for the lane flops' fan-out into the payload muxes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_lane_q <= '0;
      given_q      <= '0;
    end else begin
      entry_lane_q <= entry_lane_d;
      for (int e = 0; e < Entries; e++) begin
        given_q[e] <= |entry_lane_d[e];
      end
    end
  end

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      written[e] = |(entry_lane_q[e] & write_valid);
    end
  end

  // ===========================================================================
  // Age matrix
  // ===========================================================================

  // A new entry is younger than every entry held and than the lower lanes of its bundle,
  // which were given the entries below it
  logic [Entries-1:0][Entries-1:0] new_row;

  always_comb begin
    for (int e = 0; e < Entries; e++) begin
      for (int other = 0; other < Entries; other++) begin
        new_row[e][other] = valid_q[other] || (other < e && given_q[other]);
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
