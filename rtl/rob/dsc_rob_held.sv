// =============================================================================
// dsc_rob_held.sv : uops held by each thread
// =============================================================================

module dsc_rob_held
  import dsc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Uops written at dispatch, with their ages
    input logic                      disp_valid,
    input thread_t                   disp_thread,
    input logic    [BundleWidth-1:0] lane_valid,
    input logic    [BundleWidth-1:0] write_ok,
    input age_t    [BundleWidth-1:0] write_age,

    // Uops committed by the picked thread
    input logic                                      sel_any,
    input thread_t                                   sel_thread,
    input logic    [NumThreads-1:0][CommitWidth-1:0] thread_commit,

    // Flush of this cycle, partial ones keep the ages below flush_age
    input logic [NumThreads-1:0] flush,
    input logic [NumThreads-1:0] flush_all,
    input age_t [NumThreads-1:0] flush_age,

    output logic [NumThreads-1:0][7:0] uops_held
);

  // ===========================================================================
  // Age after the youngest held uop
  // ===========================================================================

  // Ages of a thread are consecutive in program order, so the uops that a
  // partial flush squashes number next_age - flush_age. This replaces a count
  // over every entry, which does not fit in the flush cycle.
  age_t [NumThreads-1:0] next_age_q;
  logic                  disp_any;
  age_t                  disp_next;

  always_comb begin
    disp_any  = |write_ok;
    disp_next = '0;
    for (int i = 0; i < BundleWidth; i++) begin
      if (write_ok[i]) begin
        disp_next = write_age[i] + age_t'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      next_age_q <= '0;
    end else begin
      for (int t = 0; t < NumThreads; t++) begin
        if (flush[t]) begin
          next_age_q[t] <= flush_age[t];
        end else if (disp_any && disp_thread == thread_t'(t)) begin
          next_age_q[t] <= disp_next;
        end
      end
    end
  end

  // ===========================================================================
  // Count
  // ===========================================================================

  // The committed lanes and the dispatch thread arrive late, so the count
  // after each number of commits, with and without the bundle, is formed
  // first and they pick one of them
  logic [           2:0]      lane_count;
  logic [NumThreads-1:0][7:0] held_keep;
  logic [NumThreads-1:0][7:0] held_add;
  logic [NumThreads-1:0][7:0] held_next;

  always_comb begin
    lane_count = '0;
    for (int i = 0; i < BundleWidth; i++) begin
      lane_count = lane_count + 3'(lane_valid[i]);
    end
    for (int t = 0; t < NumThreads; t++) begin
      logic       taken;
      logic [7:0] squashed;
      squashed = 8'(next_age_q[t] - flush_age[t]);
      if (flush[t] && flush_all[t]) begin
        held_keep[t] = '0;
      end else if (flush[t]) begin
        held_keep[t] = uops_held[t] - squashed;
      end else begin
        held_keep[t] = uops_held[t];
      end

      // A bundle of the thread in its flush cycle is squashed
      held_add[t] = uops_held[t] + 8'(lane_count);
      taken = disp_valid && disp_thread == thread_t'(t) && !flush[t];

      // Committed lanes form a prefix from lane 0
      held_next[t] = taken ? held_add[t] : held_keep[t];
      for (int k = 1; k <= CommitWidth; k++) begin
        logic [7:0] keep_less;
        logic [7:0] add_less;
        keep_less = held_keep[t] - 8'(k);
        add_less  = held_add[t] - 8'(k);
        if (sel_any && sel_thread == thread_t'(t) && thread_commit[t][k-1]
            && (k == CommitWidth || !thread_commit[t][k%CommitWidth])) begin
          held_next[t] = taken ? add_less : keep_less;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      uops_held <= '0;
    end else begin
      uops_held <= held_next;
    end
  end

endmodule
