// =============================================================================
// dsc_rob_held.sv : uops held by each thread
// =============================================================================

module dsc_rob_held
  import dsc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Uops written at dispatch, with their ages
    input thread_t                   disp_thread,
    input logic    [BundleWidth-1:0] write_ok,
    input age_t    [BundleWidth-1:0] write_age,

    // Uops committed by the picked thread
    input logic                          sel_any,
    input thread_t                       sel_thread,
    input logic    [NumThreads-1:0][2:0] thread_count,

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
  logic [           2:0] disp_count;

  always_comb begin
    disp_any   = |write_ok;
    disp_next  = '0;
    disp_count = '0;
    for (int i = 0; i < BundleWidth; i++) begin
      if (write_ok[i]) begin
        disp_next = write_age[i] + age_t'(1);
      end
      disp_count = disp_count + 3'(write_ok[i]);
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

  // The commit count arrives late, so it is taken off last
  logic [NumThreads-1:0][7:0] held_base;
  logic [NumThreads-1:0][7:0] held_next;

  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      logic [7:0] uops_in;
      logic [7:0] squashed;
      uops_in  = (disp_thread == thread_t'(t)) ? 8'(disp_count) : '0;
      squashed = 8'(next_age_q[t] - flush_age[t]);
      if (flush[t] && flush_all[t]) begin
        held_base[t] = '0;
      end else if (flush[t]) begin
        held_base[t] = uops_held[t] - squashed;
      end else begin
        held_base[t] = uops_held[t] + uops_in;
      end
      if (sel_any && sel_thread == thread_t'(t)) begin
        held_next[t] = held_base[t] - 8'(thread_count[t]);
      end else begin
        held_next[t] = held_base[t];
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
