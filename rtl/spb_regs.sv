// =============================================================================
// spb_regs.sv : APB4 subordinate and global registers
// =============================================================================

module spb_regs
  import spb_pkg::*;
#(
  parameter bit HAS_RINGS = 1'b1
) (
  input logic clk,
  input logic rst_n,

  // APB4
  input  logic              apb_psel,
  input  logic              apb_penable,
  input  logic              apb_pwrite,
  input  logic [APB_AW-1:0] apb_paddr,
  input  logic [      31:0] apb_pwdata,
  // Every write writes the whole register and protection is not checked, so
  // the byte strobes and PPROT are never read.
  input  logic [       3:0] apb_pstrb,
  input  logic [       2:0] apb_pprot,
  output logic              apb_pready,
  output logic [      31:0] apb_prdata,
  output logic              apb_pslverr,

  // Control and status
  output logic       ctrl_enable,
  input  logic [7:0] status_in_flight,
  input  logic       status_idle,

  // Interrupt
  input  logic [    IRQ_W-1:0] irq_evt,
  input  logic [NUM_SLOTS-1:0] shadow_free_evt,
  input  logic [NUM_SLOTS-1:0] validate_done_evt,
  output logic                 irq,

  // Software abort
  output logic              abort_valid,
  output logic [RING_W-1:0] abort_ring,
  output logic [ TAG_W-1:0] abort_tag,

  // Counters and error capture
  input logic       accepted_inc,
  input logic       completed_inc,
  input logic       error_info_valid,
  input logic [4:0] error_info,

  // Register bus to the profile manager and the ring front end
  output spb_rbus_req_t prof_rbus_req,
  input  spb_rbus_rsp_t prof_rbus_rsp,
  output spb_rbus_req_t ring_rbus_req,
  input  spb_rbus_rsp_t ring_rbus_rsp
);

  typedef enum logic [1:0] {
    TARGET_LOCAL = 2'd0,
    TARGET_PROF  = 2'd1,
    TARGET_RING  = 2'd2,
    TARGET_NONE  = 2'd3
  } target_e;

  localparam logic [APB_AW-1:0] LOCAL_END = REG_ERROR_INFO + 12'h004;
  localparam logic [APB_AW-1:0] SLOT_END = REG_SLOT_BASE + APB_AW'(unsigned'(NUM_SLOTS * SLOT_STRIDE));
  localparam logic [APB_AW-1:0] RING_END = REG_RING_BASE + APB_AW'(unsigned'(NUM_RINGS * RING_STRIDE));

  localparam logic [31:0] VERSION_VALUE = {15'd0, HAS_RINGS, SPB_VERSION_VALUE};

  // ---------------------------------------------------------------------------
  // Transfer capture
  // ---------------------------------------------------------------------------
  // The setup phase is registered, so every target sees a request from flops in
  // the access phase. A select seen without a setup phase (a manager left in its
  // access phase by reset) is taken the same way.
  logic              apb_valid_q;
  logic              apb_write_q;
  logic [APB_AW-1:0] apb_addr_q;
  logic [31:0]       apb_wdata_q;
  target_e           apb_target_q;
  target_e           apb_target_d;
  logic              apb_access;
  logic              apb_done;

  always_comb begin
    apb_target_d = TARGET_NONE;
    if (apb_paddr[1:0] == 2'b00) begin
      if (apb_paddr < LOCAL_END) begin
        apb_target_d = TARGET_LOCAL;
      end else if (apb_paddr >= REG_SLOT_BASE && apb_paddr < SLOT_END) begin
        apb_target_d = TARGET_PROF;
      end else if (HAS_RINGS && apb_paddr >= REG_RING_BASE && apb_paddr < RING_END) begin
        apb_target_d = TARGET_RING;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_valid_q  <= 1'b0;
      apb_target_q <= TARGET_NONE;
    end else if (apb_valid_q) begin
      if (apb_done) begin
        apb_valid_q <= 1'b0;
      end
    end else if (apb_psel) begin
      apb_valid_q  <= 1'b1;
      apb_target_q <= apb_target_d;
    end
  end

  always_ff @(posedge clk) begin
    if (!apb_valid_q && apb_psel) begin
      apb_write_q <= apb_pwrite;
      apb_addr_q  <= apb_paddr;
      apb_wdata_q <= apb_pwdata;
    end
  end

  assign apb_access = apb_valid_q && apb_psel && apb_penable;

  // ---------------------------------------------------------------------------
  // Forwarding
  // ---------------------------------------------------------------------------
  always_comb begin
    prof_rbus_req.valid = apb_access && apb_target_q == TARGET_PROF;
    prof_rbus_req.write = apb_write_q;
    prof_rbus_req.addr  = apb_addr_q;
    prof_rbus_req.wdata = apb_wdata_q;
    ring_rbus_req       = prof_rbus_req;
    ring_rbus_req.valid = apb_access && apb_target_q == TARGET_RING;
  end

  // ---------------------------------------------------------------------------
  // Local decode
  // ---------------------------------------------------------------------------
  logic local_access;
  logic local_write;
  logic local_mapped;

  assign local_access = apb_access && apb_target_q == TARGET_LOCAL;
  assign local_write  = local_access && apb_write_q;

  always_comb begin
    case (apb_addr_q)
      REG_ID,
      REG_VERSION,
      REG_CTRL,
      REG_STATUS,
      REG_IRQ_STATUS,
      REG_IRQ_ENABLE,
      REG_SHADOW_FREE,
      REG_VALIDATE_DONE,
      REG_ABORT,
      REG_ACCEPTED,
      REG_COMPLETED,
      REG_ERROR_INFO: local_mapped = 1'b1;
      default:        local_mapped = 1'b0;
    endcase
  end

  function automatic logic local_write_to(input logic [APB_AW-1:0] reg_addr);
    return local_write && apb_addr_q == reg_addr;
  endfunction

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  logic                  ctrl_enable_q;
  logic [IRQ_W-1:0]      irq_enable_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_enable_q <= 1'b1;
      irq_enable_q  <= '0;
    end else begin
      if (local_write_to(REG_CTRL)) begin
        ctrl_enable_q <= apb_wdata_q[0];
      end
      if (local_write_to(REG_IRQ_ENABLE)) begin
        irq_enable_q <= apb_wdata_q[IRQ_W-1:0];
      end
    end
  end

  assign ctrl_enable = ctrl_enable_q;

  // ---------------------------------------------------------------------------
  // Event registers
  // ---------------------------------------------------------------------------
  // An event in the cycle of its clear wins, so set is applied after clear.
  logic [IRQ_W-1:0]     irq_status_q;
  logic [IRQ_W-1:0]     irq_set;
  logic [IRQ_W-1:0]     irq_clear;
  logic [NUM_SLOTS-1:0] shadow_free_q;
  logic [NUM_SLOTS-1:0] shadow_free_clear;
  logic [NUM_SLOTS-1:0] validate_done_q;
  logic [NUM_SLOTS-1:0] validate_done_clear;

  always_comb begin
    irq_set                    = irq_evt;
    irq_set[IRQ_SHADOW_FREE]   = irq_evt[IRQ_SHADOW_FREE] || (|shadow_free_evt);
    irq_set[IRQ_VALIDATE_DONE] = irq_evt[IRQ_VALIDATE_DONE] || (|validate_done_evt);

    irq_clear           = local_write_to(REG_IRQ_STATUS) ? apb_wdata_q[IRQ_W-1:0] : '0;
    shadow_free_clear   = local_write_to(REG_SHADOW_FREE) ? apb_wdata_q[NUM_SLOTS-1:0] : '0;
    validate_done_clear = local_write_to(REG_VALIDATE_DONE) ? apb_wdata_q[NUM_SLOTS-1:0] : '0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q    <= '0;
      shadow_free_q   <= '0;
      validate_done_q <= '0;
    end else begin
      irq_status_q    <= (irq_status_q & ~irq_clear) | irq_set;
      shadow_free_q   <= (shadow_free_q & ~shadow_free_clear) | shadow_free_evt;
      validate_done_q <= (validate_done_q & ~validate_done_clear) | validate_done_evt;
    end
  end

  assign irq = |(irq_status_q & irq_enable_q);

  // ---------------------------------------------------------------------------
  // Abort
  // ---------------------------------------------------------------------------
  logic                  abort_valid_q;
  logic [RING_W-1:0]     abort_ring_q;
  logic [TAG_W-1:0]      abort_tag_q;
  logic                  abort_write;

  assign abort_write = local_write_to(REG_ABORT) && apb_wdata_q[31];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abort_valid_q <= 1'b0;
    end else begin
      abort_valid_q <= abort_write;
    end
  end

  always_ff @(posedge clk) begin
    if (abort_write) begin
      abort_ring_q <= apb_wdata_q[17:16];
      abort_tag_q  <= apb_wdata_q[TAG_W-1:0];
    end
  end

  assign abort_valid = abort_valid_q;
  assign abort_ring  = abort_ring_q;
  assign abort_tag   = abort_tag_q;

  // ---------------------------------------------------------------------------
  // Counters and error capture
  // ---------------------------------------------------------------------------
  logic [31:0] accepted_q;
  logic [31:0] completed_q;
  logic [4:0]  error_info_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      accepted_q   <= '0;
      completed_q  <= '0;
      error_info_q <= '0;
    end else begin
      if (accepted_inc) begin
        accepted_q <= accepted_q + 32'(1'b1);
      end
      if (completed_inc) begin
        completed_q <= completed_q + 32'(1'b1);
      end
      if (error_info_valid) begin
        error_info_q <= error_info;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read data
  // ---------------------------------------------------------------------------
  logic [31:0] local_rdata;

  always_comb begin
    local_rdata = '0;
    case (apb_addr_q)
      REG_ID:            local_rdata = SPB_ID_VALUE;
      REG_VERSION:       local_rdata = VERSION_VALUE;
      REG_CTRL:          local_rdata[0] = ctrl_enable_q;
      REG_STATUS:        local_rdata = {16'd0, status_in_flight, 7'd0, status_idle};
      REG_IRQ_STATUS:    local_rdata[IRQ_W-1:0] = irq_status_q;
      REG_IRQ_ENABLE:    local_rdata[IRQ_W-1:0] = irq_enable_q;
      REG_SHADOW_FREE:   local_rdata[NUM_SLOTS-1:0] = shadow_free_q;
      REG_VALIDATE_DONE: local_rdata[NUM_SLOTS-1:0] = validate_done_q;
      REG_ACCEPTED:      local_rdata = accepted_q;
      REG_COMPLETED:     local_rdata = completed_q;
      REG_ERROR_INFO:    local_rdata[4:0] = error_info_q;
      default:           local_rdata = '0;
    endcase
  end

  // ---------------------------------------------------------------------------
  // Response
  // ---------------------------------------------------------------------------
  logic        rsp_ready;
  logic [31:0] rsp_rdata;
  logic        rsp_err;

  always_comb begin
    case (apb_target_q)
      TARGET_LOCAL: begin
        rsp_ready = 1'b1;
        rsp_rdata = local_mapped ? local_rdata : '0;
        rsp_err   = !local_mapped;
      end
      TARGET_PROF: begin
        rsp_ready = prof_rbus_rsp.ready;
        rsp_rdata = prof_rbus_rsp.rdata;
        rsp_err   = prof_rbus_rsp.err;
      end
      TARGET_RING: begin
        rsp_ready = ring_rbus_rsp.ready;
        rsp_rdata = ring_rbus_rsp.rdata;
        rsp_err   = ring_rbus_rsp.err;
      end
      TARGET_NONE: begin
        rsp_ready = 1'b1;
        rsp_rdata = '0;
        rsp_err   = 1'b1;
      end
      default: begin
        rsp_ready = 1'b1;
        rsp_rdata = '0;
        rsp_err   = 1'b1;
      end
    endcase
  end

  assign apb_done    = apb_access && rsp_ready;
  assign apb_pready  = apb_done;
  assign apb_prdata  = (apb_done && !apb_write_q && !rsp_err) ? rsp_rdata : '0;
  assign apb_pslverr = apb_done && rsp_err;

endmodule
