// =============================================================================
// tb_ram.sv : RAM wrapper testbench
// =============================================================================

// Built twice: with the register arrays, and with SPB_SYNTH_MACROS against the
// macro simulation models. The sizes make spb_ram pick every fakeram7 kind it
// can choose (fakeram7_64x21 never wins the cost rule) and spb_ram_1r1w every
// fakeregfile kind, most of them tiled in two rows or columns. +hold=1 also
// checks that read data stays until the next read. Wrong read data and data
// not held are counted and reported apart, because only the second is a
// known failure of the macro path.
module tb_ram;

  localparam int PORTS  = 13;
  localparam int CYCLES = 20000;

  localparam int PORT_DEPTH[PORTS] = '{257, 10, 2817, 257, 385, 129, 50, 57, 16, 129, 41, 30, 8};
  localparam int PORT_WIDTH[PORTS] = '{385, 410, 40, 65, 69, 103, 82, 72, 64, 65, 100, 137, 32};
  localparam bit PORT_DUAL[PORTS] = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 1, 1, 1, 1};

  logic clk = 1'b0;
  logic run = 1'b0;
  logic hold_check = 1'b0;
  int   read_errors [PORTS];
  int   hold_errors [PORTS];
  int   checked     [PORTS];

  always #5 clk = ~clk;

  for (genvar port = 0; port < PORTS; port++) begin : g_port
    tb_ram_port #(
      .DEPTH(PORT_DEPTH[port]),
      .WIDTH(PORT_WIDTH[port]),
      .DUAL (PORT_DUAL[port])
    ) u_port (
      .clk        (clk),
      .run        (run),
      .hold_check (hold_check),
      .read_errors(read_errors[port]),
      .hold_errors(hold_errors[port]),
      .checked    (checked[port])
    );
  end

  initial begin
    int total_read_errors;
    int total_hold_errors;
    int total_checked;
    int fewest;

    hold_check = $test$plusargs("hold=1");
    repeat (2) @(posedge clk);
    run <= 1'b1;
    repeat (CYCLES) @(posedge clk);
    run <= 1'b0;
    repeat (4) @(posedge clk);

    total_read_errors = 0;
    total_hold_errors = 0;
    total_checked     = 0;
    fewest            = CYCLES;
    for (int port = 0; port < PORTS; port++) begin
      total_read_errors += read_errors[port];
      total_hold_errors += hold_errors[port];
      total_checked += checked[port];
      if (checked[port] < fewest) begin
        fewest = checked[port];
      end
    end
`ifdef SPB_SYNTH_MACROS
    $display("ram: RAM wrappers mapped to the macro models");
`endif
    if (total_read_errors == 0 && total_hold_errors == 0 && fewest >= 1000) begin
      $display("PASS ram: %0d reads checked on %0d wrappers, at least %0d each", total_checked, PORTS, fewest);
    end
    if (fewest < 1000) begin
      $display("FAIL ram: only %0d reads checked on one wrapper", fewest);
    end
    if (total_read_errors != 0) begin
      $display("FAIL ram: %0d read data errors in %0d reads", total_read_errors, total_checked);
    end
    if (total_hold_errors != 0) begin
      $display("FAIL ram: %0d read data words not held between reads", total_hold_errors);
    end
    $finish;
  end

endmodule
