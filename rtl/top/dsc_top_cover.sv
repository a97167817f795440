// =============================================================================
// dsc_top_cover.sv : cover points seen at the engine ports
// =============================================================================

module dsc_top_cover
  import dsc_pkg::*;
(
    input logic                                               clk,
    input logic                                               rst_n,
    input logic                                               presetn,
    input logic                                               psel,
    input logic          [   NumThreads-1:0][RobRowWidth-1:0] rows_used,
    input logic          [NumIssuePorts-1:0]                  iss_valid,
    input issue_t        [NumIssuePorts-1:0]                  iss,
    input logic          [   NumThreads-1:0]                  res_valid,
    input resolve_t      [   NumThreads-1:0]                  res,
    input logic          [ NumLoadPorts-1:0]                  ld_resp_valid,
    input load_outcome_e [ NumLoadPorts-1:0]                  ld_resp,
    input logic                                               trap_valid,
    input thread_t                                            trap_thread,
    input logic          [   NumThreads-1:0]                  flush_valid,
    input logic          [   NumThreads-1:0]                  walk_start
);

  localparam int LoadPortFirst = 4;
  localparam int ShadowFirst = 3;
  localparam int ShadowLast = LoadOutcomeLat;
  localparam int NumOutcomes = 3;

  default clocking cb @(posedge clk);
  endclocking

  // ===========================================================================
  // Resets
  // ===========================================================================

  logic rst_n_q;
  logic presetn_q;
  logic busy;

  always_ff @(posedge clk) begin
    rst_n_q   <= rst_n;
    presetn_q <= presetn;
  end

  assign busy = |rows_used;

  c_rst_in_traffic :
  cover property (rst_n_q && !rst_n && presetn && busy);

  c_rst_first_access :
  cover property (!rst_n_q && rst_n && psel);

  c_preset_in_traffic :
  cover property (presetn_q && !presetn && rst_n && busy);

  c_preset_first_access :
  cover property (!presetn_q && presetn && psel);

  // ===========================================================================
  // Issue ports and latency classes
  // ===========================================================================

  lat_class_e [NumIssuePorts-1:0] issue_class;

  always_comb begin
    for (int port = 0; port < NumIssuePorts; port++) begin
      issue_class[port] = lat_class(iss[port].uop.fu);
    end
  end

  // Each port lists the classes that its bank steers to it
  covergroup cg_issue @(posedge clk);
    cp_issue_i0: coverpoint issue_class[0] iff (rst_n && iss_valid[0]) {
      bins alu = {LatClassAlu}; bins mul = {LatClassMul};
    }
    cp_issue_i1: coverpoint issue_class[1] iff (rst_n && iss_valid[1]) {
      bins alu = {LatClassAlu}; bins late = {LatClassLate};
    }
    cp_issue_i2: coverpoint issue_class[2] iff (rst_n && iss_valid[2]) {bins alu = {LatClassAlu};}
    cp_issue_i3: coverpoint issue_class[3] iff (rst_n && iss_valid[3]) {bins alu = {LatClassAlu};}
    cp_issue_ld0: coverpoint issue_class[4] iff (rst_n && iss_valid[4]) {
      bins load = {LatClassLoad};
    }
    cp_issue_ld1: coverpoint issue_class[5] iff (rst_n && iss_valid[5]) {
      bins load = {LatClassLoad};
    }
    cp_issue_st: coverpoint issue_class[6] iff (rst_n && iss_valid[6]) {
      bins alu = {LatClassAlu}; bins late = {LatClassLate};
    }
    cp_issue_fp0: coverpoint issue_class[7] iff (rst_n && iss_valid[7]) {bins fpu = {LatClassFpu};}
    cp_issue_fp1: coverpoint issue_class[8] iff (rst_n && iss_valid[8]) {
      bins fpu = {LatClassFpu}; bins late = {LatClassLate};
    }
  endgroup

  cg_issue                  issue_cover = new();

  // ===========================================================================
  // Resolutions meeting other events
  // ===========================================================================

  logic    [NumThreads-1:0] trap_thread_hot;
  logic    [NumThreads-1:0] mispredict;
  logic    [NumThreads-1:0] repair;
  logic    [           1:0] repair_exit;

  always_comb begin
    for (int t = 0; t < NumThreads; t++) begin
      trap_thread_hot[t] = trap_valid && trap_thread == thread_t'(t);
      mispredict[t]      = res_valid[t] && res[t].mispredict;
      repair[t]          = mispredict[t] && res[t].ckpt.valid;
    end
    repair_exit = repair[0] ? res[0].ckpt.exit : res[1].ckpt.exit;
  end

  c_resolve_both :
  cover property (disable iff (!rst_n) &res_valid);

  c_resolve_trap :
  cover property (disable iff (!rst_n) |(res_valid & trap_thread_hot));


  c_resolve_squash :
  cover property (disable iff (!rst_n) |(res_valid & flush_valid));


  covergroup cg_repair @(posedge clk);
    cp_repair_exit: coverpoint repair_exit iff (rst_n && |repair) {
      bins exit[] = {[0 : TraceExits - 1]};
    }
  endgroup

  cg_repair repair_cover = new();

  c_walk_start :
  cover property (disable iff (!rst_n) |walk_start);


  // ===========================================================================
  // Load outcomes in the shadow
  // ===========================================================================

  // A load issued on LDk in cycle t is answered on lane k in t+5. Its shadow
  // is the issue of its dependents in t+3 to t+5, seen by its poison bit.
  typedef struct packed {
    logic       valid;
    poison_id_t bit_id;
  } load_issue_t;

  load_issue_t [          NumLoadPorts-1:0][          ShadowLast-1:0] load_q;
  poison_t     [ShadowLast-ShadowFirst-1:0]                           issued_poison;
  poison_t                                                            issued_now;
  logic        [           NumOutcomes-1:0][ShadowLast-ShadowFirst:0] shadow_seen;

  always_comb begin
    issued_now = '0;
    for (int port = 0; port < NumIssuePorts; port++) begin
      if (iss_valid[port]) issued_now = issued_now | iss[port].poison;
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < NumLoadPorts; lane++) begin
      load_q[lane] <= {
        load_q[lane][ShadowLast-2:0],
        load_issue_t
'{
            valid: iss_valid[LoadPortFirst+lane] && iss[LoadPortFirst+lane].load_bit_valid,
            bit_id: iss[LoadPortFirst+lane].load_bit
        }
      };
    end
    issued_poison <= {issued_poison[ShadowLast-ShadowFirst-2:0], issued_now};
  end

  always_comb begin
    shadow_seen = '0;
    for (int lane = 0; lane < NumLoadPorts; lane++) begin
      if (ld_resp_valid[lane] && load_q[lane][ShadowLast-1].valid) begin
        for (int outcome = 0; outcome < NumOutcomes; outcome++) begin
          if (ld_resp[lane] == load_outcome_e'(outcome)) begin
            shadow_seen[outcome][0] |= issued_poison[1][load_q[lane][ShadowLast-1].bit_id];
            shadow_seen[outcome][1] |= issued_poison[0][load_q[lane][ShadowLast-1].bit_id];
            shadow_seen[outcome][2] |= issued_now[load_q[lane][ShadowLast-1].bit_id];
          end
        end
      end
    end
  end

  c_load_shadow_hit_3 :
  cover property (disable iff (!rst_n) shadow_seen[LoadHit][0]);

  c_load_shadow_hit_4 :
  cover property (disable iff (!rst_n) shadow_seen[LoadHit][1]);

  c_load_shadow_hit_5 :
  cover property (disable iff (!rst_n) shadow_seen[LoadHit][2]);

  c_load_shadow_miss_3 :
  cover property (disable iff (!rst_n) shadow_seen[LoadMiss][0]);

  c_load_shadow_miss_4 :
  cover property (disable iff (!rst_n) shadow_seen[LoadMiss][1]);

  c_load_shadow_miss_5 :
  cover property (disable iff (!rst_n) shadow_seen[LoadMiss][2]);

  c_load_shadow_conflict_3 :
  cover property (disable iff (!rst_n) shadow_seen[LoadConflict][0]);

  c_load_shadow_conflict_4 :
  cover property (disable iff (!rst_n) shadow_seen[LoadConflict][1]);

  c_load_shadow_conflict_5 :
  cover property (disable iff (!rst_n) shadow_seen[LoadConflict][2]);

endmodule

bind dsc_top dsc_top_cover u_top_cover (
    .clk          (clk),
    .rst_n        (rst_n),
    .presetn      (presetn),
    .psel         (psel),
    .rows_used    (avail_link.rows_used),
    .iss_valid    (iss_valid),
    .iss          (iss),
    .res_valid    (res_valid),
    .res          (res),
    .ld_resp_valid(ld_resp_valid),
    .ld_resp      (ld_resp),
    .trap_valid   (trap_valid),
    .trap_thread  (trap.thread),
    .flush_valid  (flush_valid),
    .walk_start   (event_link.walk)
);
