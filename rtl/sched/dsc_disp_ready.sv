// =============================================================================
// dsc_disp_ready.sv : ready table with poison, read at dispatch
// =============================================================================

module dsc_disp_ready
  import dsc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Sources of the bundle in D
    input  ptag_ref_t [BundleWidth-1:0][NumSrcs-1:0] read_tag,
    output logic      [BundleWidth-1:0][NumSrcs-1:0] read_ready,
    output poison_t   [BundleWidth-1:0][NumSrcs-1:0] read_poison,
    output logic      [BundleWidth-1:0][NumSrcs-1:0] read_open,

    // Destinations of the bundle in D, busy from the next cycle if it fires
    input logic  [BundleWidth-1:0] busy_valid,
    input logic  [BundleWidth-1:0] lane_dst_valid,
    input ptag_t [BundleWidth-1:0] busy_tag,

    // Wake buses and poison acting this cycle
    input logic    [NumWakeBuses-1:0] wake_valid,
    input ptag_t   [NumWakeBuses-1:0] wake_tag,
    input poison_t [NumWakeBuses-1:0] wake_poison,
    input poison_t                    clear,
    input poison_t                    cancel
);

  // ===========================================================================
  // Table
  // ===========================================================================

  logic    [NumTags-1:0] ready_q;
  poison_t [NumTags-1:0] poison_q;
  logic    [NumTags-1:0] ready_d;
  poison_t [NumTags-1:0] poison_d;

  // Tags written this cycle, by destination lane and by bus
  logic    [NumTags-1:0] busy_hit;
  logic    [NumTags-1:0] wake_hit;
  poison_t [NumTags-1:0] wake_hit_poison;

  always_comb begin
    busy_hit        = '0;
    wake_hit        = '0;
    wake_hit_poison = '0;
    for (int lane = 0; lane < BundleWidth; lane++) begin
      if (busy_valid[lane]) begin
        busy_hit[tag_index(busy_tag[lane])] = 1'b1;
      end
    end
    for (int b = 0; b < NumWakeBuses; b++) begin
      if (wake_valid[b]) begin
        wake_hit[tag_index(wake_tag[b])]        = 1'b1;
        wake_hit_poison[tag_index(wake_tag[b])] = wake_poison[b];
      end
    end
  end

  // A new destination wins over a broadcast, and a cancel re-busies its tags
  always_comb begin
    for (int tag = 0; tag < NumTags; tag++) begin
      ready_d[tag]  = ready_q[tag];
      poison_d[tag] = poison_q[tag] & ~clear;
      if (busy_hit[tag]) begin
        ready_d[tag]  = 1'b0;
        poison_d[tag] = '0;
      end else if (wake_hit[tag]) begin
        ready_d[tag]  = 1'b1;
        poison_d[tag] = wake_hit_poison[tag];
      end else if (|(poison_q[tag] & cancel)) begin
        ready_d[tag]  = 1'b0;
        poison_d[tag] = '0;
      end
    end
  end

  // Reset leaves every tag ready with no poison
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ready_q  <= '1;
      poison_q <= '0;
    end else begin
      ready_q  <= ready_d;
      poison_q <= poison_d;
    end
  end

  // ===========================================================================
  // Reads
  // ===========================================================================

  // Older lanes of the bundle first, then the table. The lanes are compared without the
  // bundle's fire, which matters only to the writes. A source on a bus of this cycle is
  // matched in the bank, against the entry it is written to, so the select's bus tag never
  // reaches this table read.
  always_comb begin
    for (int lane = 0; lane < BundleWidth; lane++) begin
      for (int s = 0; s < NumSrcs; s++) begin
        logic [8:0] index;
        logic       producer_in_bundle;
        index = tag_index(read_tag[lane][s].tag);
        producer_in_bundle = 1'b0;
        for (int older = 0; older < lane; older++) begin
          if (lane_dst_valid[older] && busy_tag[older] == read_tag[lane][s].tag) begin
            producer_in_bundle = 1'b1;
          end
        end
        read_open[lane][s] = read_tag[lane][s].valid && !producer_in_bundle;
        if (!read_tag[lane][s].valid || producer_in_bundle) begin
          read_ready[lane][s]  = !read_tag[lane][s].valid;
          read_poison[lane][s] = '0;
        end else if (ready_q[index] && !(|(poison_q[index] & cancel))) begin
          read_ready[lane][s]  = 1'b1;
          read_poison[lane][s] = poison_q[index] & ~clear;
        end else begin
          read_ready[lane][s]  = 1'b0;
          read_poison[lane][s] = '0;
        end
      end
    end
  end

endmodule
