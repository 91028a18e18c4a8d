module fme_ram_1r1w #(
    parameter int DEPTH  = 256,
    parameter int WIDTH  = 32,
    parameter int ADDR_W = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              ram_rd_en_i,
    input  logic [ADDR_W-1:0] ram_rd_addr_i,
    output logic [ WIDTH-1:0] ram_rd_data_o,
    input  logic              ram_wr_en_i,
    input  logic [ADDR_W-1:0] ram_wr_addr_i,
    input  logic [ WIDTH-1:0] ram_wr_data_i
);

  // register-file macros of the PDK, depth, width and outline in nm
  // fakeregfile_128x64 is left out. Its M4 supply rails start 24 nm past the ends of
  // its pins, closer than wide-metal spacing allows, and the router left hundreds to
  // thousands of spacing faults at those pins in the source fetch and the classifier.
  localparam int MacroKinds = 2;
  localparam int MacroDepth[MacroKinds] = '{32, 64};
  localparam int MacroWidth[MacroKinds] = '{46, 64};
  localparam longint MacroSizeX[MacroKinds] = '{6080, 8360};
  localparam longint MacroSizeY[MacroKinds] = '{16800, 28000};
  localparam longint MacroHalo = 2000;
  localparam int FlopMaxBits = 4096;

  // macro of least floor with its halo, then of fewest tiles, as in fme_ram_sp
  function automatic int macro_pick(input int depth, input int width);
    int     best;
    longint best_floor;
    int     best_tiles;
    longint floor;
    int     tiles;
    best       = 0;
    best_floor = 0;
    best_tiles = 0;
    for (int kind = 0; kind < MacroKinds; kind++) begin
      tiles = ((depth + MacroDepth[kind] - 1) / MacroDepth[kind]) *
          ((width + MacroWidth[kind] - 1) / MacroWidth[kind]);
      floor = longint'(tiles) * (MacroSizeX[kind] + 2 * MacroHalo) *
          (MacroSizeY[kind] + 2 * MacroHalo);
      if (kind == 0 || floor < best_floor || (floor == best_floor && tiles < best_tiles)) begin
        best       = kind;
        best_floor = floor;
        best_tiles = tiles;
      end
    end
    return best;
  endfunction

  localparam bit Mapped = DEPTH * WIDTH > FlopMaxBits;
  localparam int Macro = macro_pick(DEPTH, WIDTH);

  if (!Mapped) begin : g_flops

    logic [WIDTH-1:0] ram_array_q[DEPTH];
    logic [WIDTH-1:0] ram_rd_data_q;

    always_ff @(posedge clk) begin
      if (ram_wr_en_i) begin
        ram_array_q[ram_wr_addr_i] <= ram_wr_data_i;
      end
    end

    // A read and a write of one address in the same cycle return the old word, so
    // callers must forward the new word themselves.
    always_ff @(posedge clk) begin
      if (ram_rd_en_i) begin
        ram_rd_data_q <= ram_array_q[ram_rd_addr_i];
      end
    end

    assign ram_rd_data_o = ram_rd_data_q;

  end else begin : g_macros

    localparam int TileDepth = MacroDepth[Macro];
    localparam int TileWidth = MacroWidth[Macro];
    localparam int TileAddrW = $clog2(TileDepth);
    localparam int Rows = (DEPTH + TileDepth - 1) / TileDepth;
    localparam int Cols = (WIDTH + TileWidth - 1) / TileWidth;
    localparam int RowW = Rows > 1 ? $clog2(Rows) : 1;
    localparam int RowSpan = 2 ** RowW;
    localparam int PadWidth = Cols * TileWidth;

    logic                 write_valid_q;
    logic [   ADDR_W-1:0] write_addr_q;
    logic [    WIDTH-1:0] write_data_q;
    logic [TileAddrW-1:0] write_tile_addr;
    logic [     RowW-1:0] write_tile_row;
    logic [ PadWidth-1:0] write_tile_data;
    logic [TileAddrW-1:0] read_tile_addr;
    logic [     RowW-1:0] read_tile_row;
    logic [ PadWidth-1:0] tile_rdata      [RowSpan];
    logic                 read_forward;
    logic                 read_fresh_q;
    logic                 read_forward_q;
    logic [    WIDTH-1:0] forward_data_q;
    logic [    WIDTH-1:0] read_word;
    // verilator lint_off UNUSEDSIGNAL
    // pad columns of the last tile are written as zero and never read
    logic [ PadWidth-1:0] read_data;
    // verilator lint_on UNUSEDSIGNAL
    logic [    WIDTH-1:0] read_hold_q;

    // delayed write
    // Writes reach the macros one cycle late and a read of the waiting word takes it
    // from here, so no read ever meets a write of its own word inside a macro, whose
    // result there the cell does not state.
    always_ff @(posedge clk) begin
      write_valid_q <= ram_wr_en_i;
    end

    always_ff @(posedge clk) begin
      if (ram_wr_en_i) begin
        write_addr_q <= ram_wr_addr_i;
        write_data_q <= ram_wr_data_i;
      end
    end

    assign read_forward = ram_rd_en_i && write_valid_q && ram_rd_addr_i == write_addr_q;

    // address split
    assign write_tile_addr = TileAddrW'(write_addr_q);
    assign write_tile_data = PadWidth'(write_data_q);
    assign read_tile_addr = TileAddrW'(ram_rd_addr_i);

    if (Rows > 1) begin : g_rows
      assign write_tile_row = RowW'(write_addr_q[ADDR_W-1:TileAddrW]);
      assign read_tile_row  = RowW'(ram_rd_addr_i[ADDR_W-1:TileAddrW]);
    end else begin : g_one_row
      assign write_tile_row = '0;
      assign read_tile_row  = '0;
    end

    // tiles
    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic tile_ren;
      logic tile_wen;

      assign tile_ren = ram_rd_en_i && read_tile_row == RowW'(row);
      assign tile_wen = write_valid_q && write_tile_row == RowW'(row);

      for (genvar col = 0; col < Cols; col++) begin : g_col
        logic [TileWidth-1:0] tile_wd;
        logic [TileWidth-1:0] tile_rd;

        assign tile_wd = write_tile_data[col*TileWidth+:TileWidth];
        assign tile_rdata[row][col*TileWidth+:TileWidth] = tile_rd;

        case (Macro)
          0: begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (tile_ren),
                .wen_in   (tile_wen),
                .raddr_in (read_tile_addr),
                .waddr_in (write_tile_addr),
                .wdata_in (tile_wd),
                .wmask_in ('1),
                .rdata_out(tile_rd)
            );
          end
          default:
          begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .wclk     (clk),
                .ren_in   (tile_ren),
                .wen_in   (tile_wen),
                .raddr_in (read_tile_addr),
                .waddr_in (write_tile_addr),
                .wdata_in (tile_wd),
                .wmask_in ('1),
                .rdata_out(tile_rd)
            );
          end
        endcase
      end
    end

    // Rows past the last read as zero, so the row select never passes the array's end.
    for (genvar row = Rows; row < RowSpan; row++) begin : g_spare_row
      assign tile_rdata[row] = '0;
    end

    // read tracking
    // There is no reset port. The flags are loaded on every clock, so they are known
    // one clock after the enables are.
    always_ff @(posedge clk) begin
      read_fresh_q   <= ram_rd_en_i && !read_forward;
      read_forward_q <= read_forward;
    end

    // The waiting word is copied on every clock, so the address compare only sets a
    // flag and never enables the wide registers.
    always_ff @(posedge clk) begin
      forward_data_q <= write_data_q;
    end

    // read data hold
    if (Rows > 1) begin : g_read_rows
      logic [RowW-1:0] read_row_q;

      always_ff @(posedge clk) begin
        if (ram_rd_en_i) begin
          read_row_q <= read_tile_row;
        end
      end

      assign read_data = tile_rdata[read_row_q];
    end else begin : g_read_one_row
      assign read_data = tile_rdata[0];
    end

    always_comb begin
      if (read_fresh_q) begin
        read_word = read_data[WIDTH-1:0];
      end else if (read_forward_q) begin
        read_word = forward_data_q;
      end else begin
        read_word = read_hold_q;
      end
    end

    always_ff @(posedge clk) begin
      if (read_fresh_q || read_forward_q) begin
        read_hold_q <= read_word;
      end
    end

    assign ram_rd_data_o = read_word;

  end

endmodule
