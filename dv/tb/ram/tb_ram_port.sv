// =============================================================================
// tb_ram_port.sv : random traffic and reference for one RAM wrapper
// =============================================================================

module tb_ram_port #(
  parameter int DEPTH = 64,
  parameter int WIDTH = 64,
  parameter bit DUAL  = 1'b0
) (
  input  logic clk,
  input  logic run,
  input  logic hold_check,
  output int   read_errors,
  output int   hold_errors,
  output int   checked
);

  localparam int AW = (DEPTH > 1) ? $clog2(DEPTH) : 1;
  localparam int REPORTED = 3;

  logic             req;
  logic             we;
  logic [   AW-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic             rd_req;
  logic [   AW-1:0] rd_addr;
  logic             wr_req;
  logic [   AW-1:0] wr_addr;
  logic [WIDTH-1:0] rdata;

  // ---------------------------------------------------------------------------
  // Wrapper
  // ---------------------------------------------------------------------------
  if (DUAL) begin : g_dual
    spb_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
    ) u_ram (
      .clk    (clk),
      .rd_req (rd_req),
      .rd_addr(rd_addr),
      .rd_data(rdata),
      .wr_req (wr_req),
      .wr_addr(wr_addr),
      .wr_data(wdata)
    );
  end else begin : g_single
    spb_ram #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
    ) u_ram (
      .clk  (clk),
      .req  (req),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
    );
  end

  // ---------------------------------------------------------------------------
  // Reference
  // ---------------------------------------------------------------------------
  logic [WIDTH-1:0] ref_mem     [DEPTH];
  logic             ref_written [DEPTH];
  logic             read_q;
  logic             read_known_q;
  logic [WIDTH-1:0] read_data_q;
  logic             held_known_q;
  logic [WIDTH-1:0] held_data_q;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  function automatic logic [AW-1:0] random_addr();
    return AW'($urandom_range(DEPTH - 1));
  endfunction

  initial begin
    for (int index = 0; index < DEPTH; index++) begin
      ref_written[index] = 1'b0;
    end
    req          = 1'b0;
    we           = 1'b0;
    rd_req       = 1'b0;
    wr_req       = 1'b0;
    addr         = '0;
    rd_addr      = '0;
    wr_addr      = '0;
    wdata        = '0;
    read_q       = 1'b0;
    read_known_q = 1'b0;
    held_known_q = 1'b0;
    read_errors  = 0;
    hold_errors  = 0;
    checked      = 0;
  end

  // Requests on the wires are taken by the wrapper at this edge, and the read
  // data of the previous edge's read is on rdata.
  always @(posedge clk) begin
    logic             reading;
    logic             read_known;
    logic [WIDTH-1:0] read_data;
    logic             next_rd_req;
    logic             next_wr_req;
    logic [   AW-1:0] next_rd_addr;
    logic [   AW-1:0] next_wr_addr;

    // Read data check
    if (read_q) begin
      if (read_known_q) begin
        checked <= checked + 1;
        if (rdata !== read_data_q) begin
          read_errors <= read_errors + 1;
          if (read_errors < REPORTED) begin
            $display("FAIL ram %0dx%0d: read data %h, expected %h", DEPTH, WIDTH, rdata, read_data_q);
          end
        end
      end
      held_known_q <= read_known_q;
      held_data_q  <= read_data_q;
    end else if (hold_check && held_known_q && rdata !== held_data_q) begin
      hold_errors  <= hold_errors + 1;
      held_known_q <= 1'b0;
      if (hold_errors < REPORTED) begin
        $display("FAIL ram %0dx%0d: read data %h not held, expected %h", DEPTH, WIDTH, rdata,
                 held_data_q);
      end
    end

    // Requests of this edge
    reading    = DUAL ? rd_req : req && !we;
    read_known = 1'b0;
    read_data  = '0;
    if (reading) begin
      read_known = ref_written[DUAL ? rd_addr : addr];
      read_data  = ref_mem[DUAL ? rd_addr : addr];
    end
    read_q       <= reading;
    read_known_q <= read_known;
    read_data_q  <= read_data;
    if (DUAL ? wr_req : req && we) begin
      ref_mem[DUAL ? wr_addr : addr]     <= wdata;
      ref_written[DUAL ? wr_addr : addr] <= 1'b1;
    end

    // Next requests
    if (run) begin
      if (DUAL) begin
        next_rd_req  = $urandom_range(99) < 60;
        next_wr_req  = $urandom_range(99) < 60;
        next_rd_addr = random_addr();
        next_wr_addr = random_addr();

        // A read of the word written on the same edge is undefined in the
        // macros, so it is dropped.
        rd_req  <= next_rd_req && !(next_wr_req && next_rd_addr == next_wr_addr);
        wr_req  <= next_wr_req;
        rd_addr <= next_rd_addr;
        wr_addr <= next_wr_addr;
      end else begin
        req  <= $urandom_range(99) < 80;
        we   <= $urandom_range(99) < 50;
        addr <= random_addr();
      end
      wdata <= random_word();
    end else begin
      req    <= 1'b0;
      rd_req <= 1'b0;
      wr_req <= 1'b0;
    end
  end

endmodule
