// =============================================================================
// dsc_rob_held.sv : uops held by each thread
// =============================================================================

module dsc_rob_held
  import dsc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Uops written at dispatch and committed
    input thread_t                       disp_thread,
    input logic    [           2:0]      disp_count,
    input logic                          sel_any,
    input thread_t                       sel_thread,
    input logic    [NumThreads-1:0][2:0] thread_count,

    // Flush of this cycle and its squash region
    input logic [NumThreads-1:0]                  flush,
    input logic [NumThreads-1:0]                  flush_all,
    input logic [NumThreads-1:0][RobRowWidth-1:0] cut_row,
    input logic [NumThreads-1:0][RobColWidth-1:0] cut_col,
    input logic [   RobRows-1:0]                  flush_rows,
    input logic [   RobRows-1:0]                  row_owner,
    input logic [   RobRows-1:0][    RobCols-1:0] entry_valid,

    output logic [NumThreads-1:0][7:0] uops_held
);

  logic [NumThreads-1:0][7:0] squash_count;

  // Squashed uops of a partial flush, counted over the live entries
  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      squash_count[t] = '0;
      for (int r = 0; r < RobRows; r++) begin
        for (int c = 0; c < RobCols; c++) begin
          if (entry_valid[r][c] && row_owner[r] == thread_t'(t)
              && (flush_rows[r] || (r == int'(cut_row[t]) && RobColWidth'(c) > cut_col[t]))) begin
            squash_count[t] = squash_count[t] + 8'd1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      uops_held <= '0;
    end else begin
      for (int t = 0; t < NumThreads; t++) begin
        logic [7:0] uops_in;
        logic [7:0] uops_out;
        uops_in  = (disp_thread == thread_t'(t)) ? 8'(disp_count) : '0;
        uops_out = (sel_any && sel_thread == thread_t'(t)) ? 8'(thread_count[t]) : '0;
        if (flush[t] && flush_all[t]) begin
          uops_held[t] <= '0;
        end else if (flush[t]) begin
          uops_held[t] <= uops_held[t] - uops_out - squash_count[t];
        end else begin
          uops_held[t] <= uops_held[t] + uops_in - uops_out;
        end
      end
    end
  end

endmodule
