// =============================================================================
// dsc_ckpt_merge.sv : repair map merged from a checkpoint's slots
// =============================================================================

module dsc_ckpt_merge
  import dsc_pkg::*;
  import dsc_ckpt_pkg::*;
(
    input logic clk,

    // Checkpoint and exit named by each thread's lane of cycle 0
    input ckpt_ref_t [NumThreads-1:0] early_ckpt,

    // Stored entries
    input map_t        [NumThreads-1:0][CkptsPerThread-1:0]                 entry_map,
    input heads_t      [NumThreads-1:0][CkptsPerThread-1:0]                 entry_heads,
    input logic        [NumThreads-1:0][CkptsPerThread-1:0]                 entry_trace,
    input slot_store_t [NumThreads-1:0][CkptsPerThread-1:0][TraceSlots-1:0] entry_slot,
    input heads_t      [NumThreads-1:0][CkptsPerThread-1:0][TraceExits-1:0] entry_exit_heads,

    // Map and heads of the repair in cycle 1, and two slots merged into one
    // register, for the checker
    output map_t   [NumThreads-1:0] repair_map,
    output heads_t [NumThreads-1:0] repair_heads,
    output logic   [NumThreads-1:0] overlap
);

  // A trace checkpoint's map takes, for each register, the slot at or before
  // the exit whose last-writer bit for that exit is set, and its heads are
  // those formed for the exit. The entry and the slots are selected by the
  // lane of cycle 0 and registered, so the repair of cycle 1 only chooses
  // between them and a walk's start. The entry read is the same in both
  // cycles, because an exit's records and heads are written by the time its
  // uop leaves R3, and the lane of cycle 0 comes after the uop has issued.
  for (genvar t = 0; t < NumThreads; t++) begin : g_thread
    ckpt_id_t entry;
    logic [1:0] exit_index;

    assign entry      = early_ckpt[t].id;
    assign exit_index = early_ckpt[t].exit;

    // At most one slot is the last writer of a register at an exit, so the
    // slots are merged by an OR without priority
    logic [NumArchRegs-1:0] merge_hit;
    logic [NumArchRegs-1:0] merge_again;
    map_t merge_tag;
    map_t merged_map;
    heads_t merged_heads;

    always_comb begin
      merge_hit   = '0;
      merge_again = '0;
      merge_tag   = '0;
      for (int k = 0; k < TraceSlots; k++) begin
        slot_store_t slot;
        slot = entry_slot[t][entry][k];
        for (int r = 0; r < NumArchRegs; r++) begin
          if (slot.merge[exit_index] && slot.index == ArchIndexWidth'(r)) begin
            merge_again[r] = merge_again[r] || merge_hit[r];
            merge_hit[r]   = 1'b1;
            merge_tag[r]   = merge_tag[r] | slot.tag;
          end
        end
      end
    end

    always_comb begin
      merged_map   = entry_map[t][entry];
      merged_heads = entry_heads[t][entry];
      if (entry_trace[t][entry]) begin
        for (int r = 0; r < NumArchRegs; r++) begin
          if (merge_hit[r]) begin
            merged_map[r] = merge_tag[r];
          end
        end
        merged_heads = entry_exit_heads[t][entry][exit_index];
      end
    end

    always_ff @(posedge clk) begin
      repair_map[t]   <= merged_map;
      repair_heads[t] <= merged_heads;
      overlap[t]      <= entry_trace[t][entry] && (merge_again != '0);
    end
  end

endmodule
