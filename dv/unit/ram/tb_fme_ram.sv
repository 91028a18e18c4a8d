// random traffic against each RAM wrapper, in flops and on macros, with write data
// driven on every cycle so that a read that disturbs the array is seen
module tb_fme_ram_sp_port #(
    parameter int DEPTH = 64,
    parameter int WIDTH = 16
) (
    input  logic clk,
    input  logic run,
    output int   errors,
    output int   checks
);
  localparam int AddrW = $clog2(DEPTH);

  logic             en;
  logic             we;
  logic [AddrW-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  logic [WIDTH-1:0] model       [DEPTH];
  bit               written     [DEPTH];
  logic [WIDTH-1:0] expect_q;
  bit               check_q;
  logic [WIDTH-1:0] held_q;
  bit               held_valid_q;

  fme_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk        (clk),
      .ram_en_i   (en),
      .ram_we_i   (we),
      .ram_addr_i (addr),
      .ram_wdata_i(wdata),
      .ram_rdata_o(rdata)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  // stimulus, changed on the falling edge
  always @(negedge clk) begin
    en    <= run && ($urandom_range(0, 3) != 0);
    we    <= $urandom_range(0, 2) == 0;
    addr  <= AddrW'($urandom_range(0, DEPTH - 1));
    wdata <= random_word();
  end

  initial begin
    errors = 0;
    checks = 0;
  end

  always @(posedge clk) begin
    check_q <= 1'b0;
    if (check_q) begin
      checks++;
      if (rdata !== expect_q) begin
        errors++;
        $error("ram_sp %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rdata, expect_q);
      end
    end else if (held_valid_q && rdata !== held_q) begin
      errors++;
      $error("ram_sp %0dx%0d: read data changed without a read", DEPTH, WIDTH);
    end
    if (check_q) begin
      held_q       <= rdata;
      held_valid_q <= 1'b1;
    end
    if (en === 1'b1) begin
      if (we) begin
        model[addr]   <= wdata;
        written[addr] <= 1'b1;
      end else begin
        held_valid_q <= 1'b0;
        if (written[addr]) begin
          expect_q <= model[addr];
          check_q  <= 1'b1;
        end
      end
    end
  end
endmodule

module tb_fme_ram_1r1w_port #(
    parameter int DEPTH = 32,
    parameter int WIDTH = 16
) (
    input  logic clk,
    input  logic run,
    output int   errors,
    output int   checks
);
  localparam int AddrW = $clog2(DEPTH);

  logic             rd_en;
  logic [AddrW-1:0] rd_addr;
  logic [WIDTH-1:0] rd_data;
  logic             wr_en;
  logic [AddrW-1:0] wr_addr;
  logic [WIDTH-1:0] wr_data;

  logic [WIDTH-1:0] model       [DEPTH];
  bit               written     [DEPTH];
  logic [WIDTH-1:0] expect_q;
  bit               check_q;
  logic [WIDTH-1:0] held_q;
  bit               held_valid_q;

  fme_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk          (clk),
      .ram_rd_en_i  (rd_en),
      .ram_rd_addr_i(rd_addr),
      .ram_rd_data_o(rd_data),
      .ram_wr_en_i  (wr_en),
      .ram_wr_addr_i(wr_addr),
      .ram_wr_data_i(wr_data)
  );

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word = '0;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom);
    end
    return word;
  endfunction

  // reads and writes crowd a few addresses now and then, so back-to-back and
  // same-address pairs happen often
  always @(negedge clk) begin
    int span;
    span = $urandom_range(0, 1) ? 4 : DEPTH;
    rd_en   <= run && ($urandom_range(0, 2) != 0);
    rd_addr <= AddrW'($urandom_range(0, span - 1));
    wr_en   <= run && ($urandom_range(0, 2) != 0);
    wr_addr <= AddrW'($urandom_range(0, span - 1));
    wr_data <= random_word();
  end

  initial begin
    errors = 0;
    checks = 0;
  end

  // a read in the cycle of a write to its address returns the old word
  always @(posedge clk) begin
    check_q <= 1'b0;
    if (check_q) begin
      checks++;
      if (rd_data !== expect_q) begin
        errors++;
        $error("ram_1r1w %0dx%0d: read %h, expected %h", DEPTH, WIDTH, rd_data, expect_q);
      end
    end else if (held_valid_q && rd_data !== held_q) begin
      errors++;
      $error("ram_1r1w %0dx%0d: read data changed without a read", DEPTH, WIDTH);
    end
    if (check_q) begin
      held_q       <= rd_data;
      held_valid_q <= 1'b1;
    end
    if (wr_en === 1'b1) begin
      model[wr_addr]   <= wr_data;
      written[wr_addr] <= 1'b1;
    end
    if (rd_en === 1'b1) begin
      held_valid_q <= 1'b0;
      if (written[rd_addr]) begin
        expect_q <= model[rd_addr];
        check_q  <= 1'b1;
      end
    end
  end
endmodule

module tb_fme_ram;
  localparam int Ports = 6;
  localparam int Cycles = 20000;

  logic clk = 1'b0;
  logic run = 1'b0;
  int   errors [Ports];
  int   checks [Ports];

  always #5 clk = !clk;

  // flops, one macro, macros tiled in depth and width
  tb_fme_ram_sp_port #(.DEPTH(64), .WIDTH(16)) u_sp_flops (.clk, .run, .errors(errors[0]), .checks(checks[0]));
  tb_fme_ram_sp_port #(.DEPTH(200), .WIDTH(30)) u_sp_macro (.clk, .run, .errors(errors[1]), .checks(checks[1]));
  tb_fme_ram_sp_port #(.DEPTH(600), .WIDTH(70)) u_sp_tiled (.clk, .run, .errors(errors[2]), .checks(checks[2]));
  tb_fme_ram_1r1w_port #(.DEPTH(32), .WIDTH(16)) u_rf_flops (.clk, .run, .errors(errors[3]), .checks(checks[3]));
  tb_fme_ram_1r1w_port #(.DEPTH(64), .WIDTH(80)) u_rf_macro (.clk, .run, .errors(errors[4]), .checks(checks[4]));
  tb_fme_ram_1r1w_port #(.DEPTH(300), .WIDTH(50)) u_rf_tiled (.clk, .run, .errors(errors[5]), .checks(checks[5]));

  initial begin
    int total_errors;
    int total_checks;
    repeat (4) @(posedge clk);
    run = 1'b1;
    repeat (Cycles) @(posedge clk);
    run = 1'b0;
    repeat (4) @(posedge clk);
    total_errors = 0;
    total_checks = 0;
    for (int port = 0; port < Ports; port++) begin
      total_errors += errors[port];
      total_checks += checks[port];
      if (checks[port] < Cycles / 10) begin
        total_errors++;
        $error("port %0d: only %0d reads checked", port, checks[port]);
      end
    end
    $display("tb_fme_ram: %0d reads checked, %0d errors", total_checks, total_errors);
    if (total_errors == 0) $display("tb_fme_ram: PASS");
    $finish;
  end
endmodule
