// =============================================================================
// dsc_tfill_buffer.sv : capture buffer of one thread
// =============================================================================

module dsc_tfill_buffer
  import dsc_pkg::*;
#(
    parameter int Depth = 48
) (
    input logic clk,
    input logic rst_n,
    input logic enable,

    // Dispatched decode-path uops of this thread
    input logic                       capture_valid,
    input ctx_t                       capture_ctx,
    input logic     [BundleWidth-1:0] capture_lanes,
    input capture_t [BundleWidth-1:0] capture_lane,

    // Retired uops of this thread
    input logic    [CommitWidth-1:0] commit_valid,
    input rob_id_t [CommitWidth-1:0] commit_rob_id,

    // Squash at or after flush_age (or everything), younger than mispredict_age
    input logic flush_valid,
    input logic flush_all,
    input age_t flush_age,
    input logic mispredict_valid,
    input age_t mispredict_age,
    input logic invalidate,

    // Oldest retired entry, offered while a retired block end lies ahead
    output logic     head_valid,
    output capture_t head_entry,
    output ctx_t     head_ctx,
    output logic     head_bad,
    input  logic     pop,
    output logic     holding
);

  // ===========================================================================
  // Types
  // ===========================================================================

  localparam int IndexWidth = $clog2(Depth);
  localparam int CountWidth = $clog2(Depth + 1);

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [CountWidth-1:0] count_t;

  typedef struct packed {
    capture_t uop;
    ctx_t     ctx;
  } slot_t;

  function automatic index_t wrap_add(index_t base, count_t step);
    logic [CountWidth:0] sum;
    sum = {1'b0, count_t'(base)} + {1'b0, step};
    return (int'(sum) >= Depth) ? index_t'(int'(sum) - Depth) : index_t'(sum);
  endfunction

  function automatic index_t wrap_sub(index_t base, count_t step);
    return (count_t'(base) >= step) ? index_t'(count_t'(base) - step)
                                    : index_t'(int'(base) + Depth - int'(step));
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================

  slot_t              entry        [Depth];
  logic   [Depth-1:0] pending;
  logic   [Depth-1:0] bad;
  index_t             head;
  index_t             confirm;
  index_t             tail;
  count_t             count;
  count_t             unconfirmed;
  count_t             ready_blocks;
  logic               skip;

  // ===========================================================================
  // Squash by age
  // ===========================================================================

  // A squash wins over a retirement in the same cycle (possible only with a
  // full flush), so that the pointers never cross; the block is then dropped
  logic   [Depth-1:0] squash;
  logic   [Depth-1:0] marked;
  count_t             squashed;

  always_comb begin
    for (int i = 0; i < Depth; i++) begin
      age_t age;
      age = entry[i].uop.age;
      squash[i] = pending[i] &&
          ((flush_valid && (flush_all || (age == flush_age) || age_younger(age, flush_age))) ||
           (mispredict_valid && age_younger(age, mispredict_age)));
      marked[i] = pending[i] && mispredict_valid && (age == mispredict_age);
    end
    squashed = count_t'($countones(squash));
  end

  // ===========================================================================
  // Capture
  // ===========================================================================

  logic [BundleWidth-1:0] placed;
  logic [BundleWidth-1:0] keep;
  logic [BundleWidth-1:0] write_lanes;
  logic                   group_ok;
  logic                   group_write;
  logic                   overflow;
  logic                   started;
  logic                   room;

  // A group arriving with a flush or mispredict of its thread is dropped whole,
  // and a group is taken only with room for a full one. Lane positions then do
  // not depend on either, which keeps the age compare and the lane count off
  // the entry write enables; a block that loses uops this way is dropped like
  // any other cut block.
  assign room     = count <= count_t'(Depth - BundleWidth);
  assign group_ok = capture_valid && !flush_valid && !mispredict_valid;

  always_comb begin
    logic seen_start;
    seen_start = 1'b0;
    for (int k = 0; k < BundleWidth; k++) begin
      // After a lost uop, capture resumes at the next block start
      seen_start = seen_start || (capture_lanes[k] && capture_lane[k].block_start);
      placed[k]  = capture_valid && capture_lanes[k] && (!skip || seen_start);
    end
    keep     = group_ok ? placed : '0;
    started  = skip && (keep != '0);
    overflow = (keep != '0) && !room;
  end

  assign group_write = group_ok && enable && !invalidate && room;
  assign write_lanes = group_write ? placed : '0;

  // Lane k goes to the entry after the lanes placed before it
  count_t [BundleWidth-1:0] lane_offset;

  always_comb begin
    count_t offset;
    offset = '0;
    for (int k = 0; k < BundleWidth; k++) begin
      lane_offset[k] = offset;
      offset         = offset + count_t'(placed[k]);
    end
  end

  logic [Depth-1:0] written;

  for (genvar i = 0; i < Depth; i++) begin : g_entry
    slot_t data;
    slot_t write_data;
    logic  target;
    logic  entry_clk;

    always_comb begin
      target     = 1'b0;
      write_data = '0;
      for (int k = 0; k < BundleWidth; k++) begin
        if (placed[k] && (wrap_add(tail, lane_offset[k]) == index_t'(i))) begin
          target     = 1'b1;
          write_data = '{uop: capture_lane[k], ctx: capture_ctx};
        end
      end
    end

    assign written[i] = target && group_write;

    dsc_clock_gate u_entry_gate (
        .clk        (clk),
        .enable     (written[i]),
        .test_enable(1'b0),
        .gated_clk  (entry_clk)
    );

    always_ff @(posedge entry_clk) begin
      if (written[i]) begin
        data <= write_data;
      end
    end

    assign entry[i] = data;
  end

  // ===========================================================================
  // Confirm by retirement
  // ===========================================================================

  count_t retired;
  count_t block_ends;
  logic [Depth-1:0] confirmed;

  always_comb begin
    logic run;
    run        = 1'b1;
    retired    = '0;
    block_ends = '0;
    confirmed  = '0;
    for (int j = 0; j < CommitWidth; j++) begin
      index_t idx;
      logic   match;
      idx   = wrap_add(confirm, count_t'(j));
      match = 1'b0;
      for (int k = 0; k < CommitWidth; k++) begin
        match = match || (commit_valid[k] && (commit_rob_id[k] == entry[idx].uop.rob_id));
      end
      run = run && match && (count_t'(j) < unconfirmed) && !squash[idx];
      if (run) begin
        retired        = retired + count_t'(1);
        block_ends     = block_ends + count_t'(entry[idx].uop.block_end);
        confirmed[idx] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Pointers
  // ===========================================================================

  count_t kept;
  count_t popped;

  assign kept   = count_t'($countones(write_lanes));
  assign popped = count_t'(pop && head_valid);

  always_ff @(posedge clk) begin
    if (!rst_n || invalidate) begin
      pending      <= '0;
      bad          <= '0;
      head         <= '0;
      confirm      <= '0;
      tail         <= '0;
      count        <= '0;
      unconfirmed  <= '0;
      ready_blocks <= '0;
      skip         <= 1'b1;
    end else begin
      pending <= (pending & ~squash & ~confirmed) | written;
      bad <= (bad | marked) & ~written;
      head <= wrap_add(head, popped);
      confirm <= wrap_add(confirm, retired);
      tail <= wrap_add(wrap_sub(tail, squashed), kept);
      count <= count + kept - squashed - popped;
      unconfirmed <= unconfirmed + kept - squashed - retired;
      ready_blocks <= ready_blocks + block_ends
          - count_t'(pop && head_valid && head_entry.block_end);
      if (flush_valid || mispredict_valid || (keep != '0 && (!enable || overflow))) begin
        skip <= 1'b1;
      end else if (started) begin
        skip <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Head
  // ===========================================================================

  assign head_valid = (count != unconfirmed) && (ready_blocks != '0);
  assign head_entry = entry[head].uop;
  assign head_ctx   = entry[head].ctx;
  assign head_bad   = bad[head];
  assign holding    = count != '0;

endmodule
