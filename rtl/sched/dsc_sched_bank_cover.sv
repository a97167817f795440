// =============================================================================
// dsc_sched_bank_cover.sv : cover point of a reservation masking select
// =============================================================================

module dsc_sched_bank_cover
  import dsc_pkg::*;
#(
    parameter int Entries = BankEntries
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic         [  Entries-1:0]                    candidate,
    input sched_entry_t [  Entries-1:0]                    payload_q,
    input logic         [BankPorts-1:0][NumLatClasses-1:0] class_busy
);

  logic masked;

  always_comb begin
    masked = 1'b0;
    for (int port = 0; port < BankPorts; port++) begin
      for (int e = 0; e < Entries; e++) begin
        if (candidate[e] && payload_q[e].port_ok[port]
            && |(class_busy[port] & payload_q[e].lat_onehot)) begin
          masked = 1'b1;
        end
      end
    end
  end

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); c_reservation_masks :
  cover property (masked);

endmodule

bind dsc_sched_bank dsc_sched_bank_cover #(
    .Entries(Entries)
) u_bank_cover (
    .clk       (clk),
    .rst_n     (rst_n),
    .candidate (u_select.candidate),
    .payload_q (payload_q),
    .class_busy(class_busy)
);
