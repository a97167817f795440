// =============================================================================
// dsc_tc_cover.sv : cover points of fills meeting lookups
// =============================================================================

module dsc_tc_cover (
    input logic clk,
    input logic rst_n,
    input logic fill_valid,
    input logic claimed,
    input logic accept,
    input logic invalidate,
    input logic fill_bubble,
    input logic repair_due_taken
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); c_fill_meets_lookup :
  cover property (fill_valid && claimed && accept);

  c_fill_meets_invalidate :
  cover property (fill_valid && claimed && invalidate);

  c_fill_bubble :
  cover property (fill_bubble);

  c_repair_due_taken :
  cover property (repair_due_taken);

endmodule

bind dsc_tc dsc_tc_cover u_tc_cover (
    .clk             (clk),
    .rst_n           (rst_n),
    .fill_valid      (fill_if.valid),
    .claimed         (claimed),
    .accept          (accept),
    .invalidate      (flush_if.invalidate),
    .fill_bubble     (fill_bubble),
    .repair_due_taken(accept && repair_due[treq_thread])
);
