// =============================================================================
// coverage.vlt : RTL lines left out of the coverage figures
// =============================================================================

`verilator_config

// Every entry is one coverage_off line with its reason on the line above and
// the source text of the excluded line at its end. make coverage fails when
// the line no longer holds that text, so an entry follows its line.

// Default arm for an unused state encoding, which the reset state register never holds
coverage_off -file "*rtl/spb_edge_fetch.sv" -lines 139           // default: begin
coverage_off -file "*rtl/spb_encoder.sv" -lines 161              // default:   state_q <= ENC_IDLE;
coverage_off -file "*rtl/spb_inline_seq.sv" -lines 259           // default: begin
coverage_off -file "*rtl/spb_offload_cpl.sv" -lines 192          // default: begin
coverage_off -file "*rtl/spb_offload_queue.sv" -lines 274        // default: begin
coverage_off -file "*rtl/spb_offload_stream.sv" -lines 317       // default: begin
coverage_off -file "*rtl/spb_output.sv" -lines 185               // default: begin
coverage_off -file "*rtl/spb_ring_cq.sv" -lines 276              // default: begin
coverage_off -file "*rtl/spb_ring_fe.sv" -lines 364              // default: begin
coverage_off -file "*rtl/spb_router_enc.sv" -lines 342           // default: begin
coverage_off -file "*rtl/spb_slot_control.sv" -lines 110         // default: begin

// Default arm of a case over every encoding of its state, never taken
coverage_off -file "*rtl/spb_job_router.sv" -lines 385           // default: begin
coverage_off -file "*rtl/spb_prof_ctl.sv" -lines 229             // default:    edge_state_q <= ED_IDLE;

// Default arm of a case over every encoding of the access target, never taken
coverage_off -file "*rtl/spb_regs.sv" -lines 329                 // default: begin

// Macro choice of the RAM wrappers in the macro builds, evaluated only at
// elaboration for a localparam
coverage_off -file "*rtl/spb_ram.sv" -lines 52                   // function automatic int tiling_cost(input int kind);
coverage_off -file "*rtl/spb_ram.sv" -lines 58                   // function automatic int cheapest_kind();
coverage_off -file "*rtl/spb_ram.sv" -lines 60                   // for (int kind = 1; kind < KINDS; kind++) begin
coverage_off -file "*rtl/spb_ram.sv" -lines 61                   // if (tiling_cost(kind) < tiling_cost(best)) begin
coverage_off -file "*rtl/spb_ram_1r1w.sv" -lines 45              // function automatic int tiling_cost(input int kind);
coverage_off -file "*rtl/spb_ram_1r1w.sv" -lines 51              // function automatic int cheapest_kind();
coverage_off -file "*rtl/spb_ram_1r1w.sv" -lines 53              // for (int kind = 1; kind < KINDS; kind++) begin
coverage_off -file "*rtl/spb_ram_1r1w.sv" -lines 54              // if (tiling_cost(kind) < tiling_cost(best)) begin
