// =============================================================================
// lint/verilator.vlt : Verilator lint waivers
// =============================================================================

`verilator_config

// Package constants
// The package serves both builds, the register map and the software header, so
// every build leaves some of its parameters unused.
lint_off -rule UNUSEDPARAM -file "*/spb_pkg.sv"

// GF multiplier and permutation
// The leading coefficient of the field polynomial follows from the field size,
// so bit 8 of their polynomial ports is never read.
lint_off -rule UNUSEDSIGNAL -file "*/spb_gf_mul.sv" -match "*'poly'*"
lint_off -rule UNUSEDSIGNAL -file "*/spb_gf_perm.sv" -match "*'in_poly'*"

// Engine configuration
// The engines take the whole engine configuration and read only the fields
// their step needs (the VN engine never reads the field or the budget).
lint_off -rule UNUSEDSIGNAL -file "*/spb_vn_engine.sv" -match "*'in_cfg'*"
lint_off -rule UNUSEDSIGNAL -file "*/spb_decision.sv" -match "*'in_cfg'*"

// Row check
// The row check reads only the row fields and the row end of the edge tag.
lint_off -rule UNUSEDSIGNAL -file "*/spb_syndrome.sv" -match "*'in_tag'*"

// Check engine
// The fill symbols of a check step always lie below n_m, so the check engine
// never reads the field size.
lint_off -rule UNUSEDSIGNAL -file "*/spb_ecn.sv" -match "*'in_cfg'*"

// Forward-backward unit
// A step is presented to an engine only after the engine has announced that it
// will take it, so the engine's ready is read only by the bound checker.
lint_off -rule UNUSEDSIGNAL -file "*/spb_fb_unit.sv" -match "*'engine_in_ready'*"
// The store is addressed by slot, so the index of an input edge and the row
// and operand indices of a selected step are read only by the bound checkers.
lint_off -rule UNUSEDSIGNAL -file "*/spb_fb_unit.sv" -match "*'in_index'*"
lint_off -rule UNUSEDSIGNAL -file "*/spb_fb_unit.sv" -match "*'sel_row_q'*"
lint_off -rule UNUSEDSIGNAL -file "*/spb_fb_unit.sv" -match "*'sel_a_q'*"
lint_off -rule UNUSEDSIGNAL -file "*/spb_fb_unit.sv" -match "*'sel_b_q'*"

// VN unit
// The order queue state of the output merge is read only by the bound checker.
lint_off -rule UNUSEDSIGNAL -file "*/spb_vn_unit.sv" -match "*'order_pop'*"
lint_off -rule UNUSEDSIGNAL -file "*/spb_vn_unit.sv" -match "*'order_head_valid'*"

// Profile validation header
// The validator has no rule on the offset and never reads it.
lint_off -rule UNUSEDSIGNAL -file "*/spb_profile_mgr.sv" -match "*'val_hdr'*"

// Check node package
// The package holds the types of the check engine and the forward-backward
// unit, and each of them uses only its own.
lint_off -rule UNUSEDPARAM -file "*/spb_cn_pkg.sv"

// APB4 subordinate
// Every write writes the whole register and protection is not checked, so the
// byte strobes and PPROT are never read.
lint_off -rule UNUSEDSIGNAL -file "*/spb_regs.sv" -match "*'apb_pstrb'*"
lint_off -rule UNUSEDSIGNAL -file "*/spb_regs.sv" -match "*'apb_pprot'*"

// Decoder core frame record
// Every scheduler unit takes the whole frame record and reads only the fields
// its own step needs. The job header also carries the puncturing and encoder
// fields, which the decoder core never reads.
lint_off -rule UNUSEDSIGNAL -file "*/spb_edge_fetch.sv" -match "*'info_q'*"
lint_off -rule UNUSEDSIGNAL -file "*/spb_layer_issue.sv" -match "*'info_q'*"
lint_off -rule UNUSEDSIGNAL -file "*/spb_layer_retire.sv" -match "*'info_q'*"
lint_off -rule UNUSEDSIGNAL -file "*/spb_layer_sched.sv" -match "*info'*"
lint_off -rule UNUSEDSIGNAL -file "*/spb_c2v_write.sv" -match "*info'*"
lint_off -rule UNUSEDSIGNAL -file "*/spb_former_write.sv" -match "*'chan_info'*"
lint_off -rule UNUSEDSIGNAL -file "*/spb_frame_table.sv" -match "*'job_hdr'*"

// Former write port
// The write user field of the former port carries the frame only.
lint_off -rule UNUSEDSIGNAL -file "*/spb_former_write.sv" -match "*'mem_wr_done_user'*"

// Scheduler observation points
// The obs_ signals are read only by the bound checker and the testbench.
lint_off -rule UNUSEDSIGNAL -file "*/spb_layer_sched.sv" -match "*'obs_*"

// Message memory observation point
// The queued requests are marked for the bound checkers only.
lint_off -rule UNUSEDSIGNAL -file "*/spb_msg_mem.sv" -match "*'obs_*"

// Encoder job record
// The encoder takes the whole job record, profile header and derived values
// and reads only what an encode job needs, none of the decoder settings, HARQ
// fields or the layer count.
lint_off -rule UNUSEDSIGNAL -file "*/spb_encoder.sv" -match "*'job'*"
lint_off -rule UNUSEDSIGNAL -file "*/spb_encoder.sv" -match "*'job_hdr'*"
lint_off -rule UNUSEDSIGNAL -file "*/spb_encoder.sv" -match "*'job_derived'*"

// Encoder GF tables
// Inverse answers come back in request order, so the echoed symbol is not
// needed. Profiles reach the encoder validated, so their polynomial is
// primitive.
lint_off -rule UNUSEDSIGNAL -file "*/spb_encoder.sv" -match "*'lookup_rsp_sym'*"
lint_off -rule UNUSEDSIGNAL -file "*/spb_encoder.sv" -match "*'tables_primitive'*"

// Encoder scan pass
// The scan pass finds rows by their last edge and never reads the layer end.
lint_off -rule UNUSEDSIGNAL -file "*/spb_enc_scan.sv" -match "*'take_edge'*"

// Encoder package
// The package serves every encoder module, and each one uses only part of it.
lint_off -rule UNUSEDPARAM -file "*/spb_enc_pkg.sv"

// Burst header
// Bits 47:39 of the burst header are reserved and ignored.
lint_off -rule UNUSEDSIGNAL -file "*/spb_burst_fe.sv" -match "*'header'*"

// Output packet header
// The packet header takes the tag, slot and generation from the job record.
lint_off -rule UNUSEDSIGNAL -file "*/spb_out_packet.sv" -match "*'res_job'*"

// DMA write address
// Write commands start on a 16-byte boundary, so address bits 3:0 are not read.
lint_off -rule UNUSEDSIGNAL -file "*/spb_dma_wr_chan.sv" -match "*'cmd_addr'*"

// Completion queue
// Tag and sequence number of a completion are already in its queue entry from
// the acceptance; the bound checker compares them.
lint_off -rule UNUSEDSIGNAL -file "*/spb_ring_cq.sv" -match "*'cpl'*"

// Offload results
// The output address table is indexed by the low sequence bits of the jobs in
// flight, output buffers start on 16-byte boundaries, and the completion takes
// only its own fields from the job record.
lint_off -rule UNUSEDSIGNAL -file "*/spb_offload_cpl.sv" -match "*'acc_seq'*"
lint_off -rule UNUSEDSIGNAL -file "*/spb_offload_cpl.sv" -match "*'acc_out_addr'*"
lint_off -rule UNUSEDSIGNAL -file "*/spb_offload_cpl.sv" -match "*'core_res_job'*"

// Offload job queue
// The queue keeps the input and HARQ addresses and the length of a descriptor;
// its other fields travel in the job record, and the output address is held
// by the result path.
lint_off -rule UNUSEDSIGNAL -file "*/spb_offload_queue.sv" -match "*'job_desc'*"

// Offload stream
// A stream keeps only the code size, puncturing and identity fields of the
// head job.
lint_off -rule UNUSEDSIGNAL -file "*/spb_offload_stream.sv" -match "*'head_job'*"
lint_off -rule UNUSEDSIGNAL -file "*/spb_offload_stream.sv" -match "*'head_hdr'*"
lint_off -rule UNUSEDSIGNAL -file "*/spb_offload_stream.sv" -match "*'head_derived'*"

// Inline top
// An Inline abort names no ring or tag, the ring register bus has no target in
// this build, and the profile manager's encoder port is left idle.
lint_off -rule UNUSEDSIGNAL -file "*/spb_inline.sv" -match "*'regs_abort_ring'*"
lint_off -rule UNUSEDSIGNAL -file "*/spb_inline.sv" -match "*'regs_abort_tag'*"
lint_off -rule UNUSEDSIGNAL -file "*/spb_inline.sv" -match "*'ring_rbus_req'*"
lint_off -rule UNUSEDSIGNAL -file "*/spb_inline.sv" -match "*'et_req_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*/spb_inline.sv" -match "*'et_rsp_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*/spb_inline.sv" -match "*'et_rsp_data'*"

// Job router encoder side
// An encode result takes its status and cause from the encoder's completion
// and its job fields from the router's own copy of the job.
lint_off -rule UNUSEDSIGNAL -file "*/spb_router_enc.sv" -match "*'done_cpl'*"

// Decoder core side outputs
// The inverse table size follows from the field, and a row result returns on
// its own lane, so the former's end marker and the row check's lane field are
// not read.
lint_off -rule UNUSEDSIGNAL -file "*/spb_dec_core.sv" -match "*'inv_last'*"
lint_off -rule UNUSEDSIGNAL -file "*/spb_dec_core.sv" -match "*'row_lane'*"
