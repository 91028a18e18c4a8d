module fme_ram_sp #(
    parameter int DEPTH      = 256,
    parameter int WIDTH      = 32,
    parameter int ADDR_W     = $clog2(DEPTH),
    parameter bit OUTPUT_REG = 1'b0
) (
    input  logic              clk,
    input  logic              ram_en_i,
    input  logic              ram_we_i,
    input  logic [ADDR_W-1:0] ram_addr_i,
    input  logic [ WIDTH-1:0] ram_wdata_i,
    output logic [ WIDTH-1:0] ram_rdata_o
);

  // single-port macros of the PDK, depth, width and outline in nm
  localparam int MacroKinds = 9;
  localparam int MacroDepth[MacroKinds] = '{64, 64, 64, 64, 128, 256, 256, 256, 2048};
  localparam int MacroWidth[MacroKinds] = '{21, 25, 28, 256, 64, 32, 34, 256, 39};
  localparam longint MacroSizeX[MacroKinds] = '{
      5510,
      13110,
      14630,
      33250,
      16720,
      8360,
      8930,
      33250,
      20330
  };
  localparam longint MacroSizeY[MacroKinds] = '{
      11200,
      6000,
      6000,
      46800,
      21600,
      42000,
      42000,
      84000,
      166600
  };
  localparam longint MacroHalo = 2000;
  localparam int FlopMaxBits = 4096;

  // macro of least floor with its halo, then of fewest tiles
  // The halo that placement keeps round every macro is counted, so a deep array takes a
  // few tall macros rather than many small ones. A ring bank of 8,160 x 160 bits takes 20
  // fakeram7_2048x39 in place of 160 fakeram7_256x32, for 21% more cell area but 9% less
  // floor.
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

    logic [WIDTH-1:0] ram_array_q [DEPTH];
    logic [WIDTH-1:0] ram_rdata_q;

    always_ff @(posedge clk) begin
      if (ram_en_i && ram_we_i) begin
        ram_array_q[ram_addr_i] <= ram_wdata_i;
      end
    end

    always_ff @(posedge clk) begin
      if (ram_en_i && !ram_we_i) begin
        ram_rdata_q <= ram_array_q[ram_addr_i];
      end
    end

    if (OUTPUT_REG) begin : g_output_reg
      logic read_fresh_q;
      logic [WIDTH-1:0] ram_output_q;

      always_ff @(posedge clk) begin
        read_fresh_q <= ram_en_i && !ram_we_i;
      end

      always_ff @(posedge clk) begin
        if (read_fresh_q) begin
          ram_output_q <= ram_rdata_q;
        end
      end

      assign ram_rdata_o = ram_output_q;
    end else begin : g_direct
      assign ram_rdata_o = ram_rdata_q;
    end

  end else begin : g_macros

    localparam int TileDepth = MacroDepth[Macro];
    localparam int TileWidth = MacroWidth[Macro];
    localparam int TileAddrW = $clog2(TileDepth);
    localparam int Rows = (DEPTH + TileDepth - 1) / TileDepth;
    localparam int Cols = (WIDTH + TileWidth - 1) / TileWidth;
    localparam int RowW = Rows > 1 ? $clog2(Rows) : 1;
    localparam int RowSpan = 2 ** RowW;
    localparam int PadWidth = Cols * TileWidth;

    logic [TileAddrW-1:0] tile_addr;
    logic [     RowW-1:0] tile_row;
    logic [ PadWidth-1:0] tile_wdata;
    logic [ PadWidth-1:0] tile_rdata   [RowSpan];
    logic                 read_issue;
    logic                 read_fresh_q;
    // verilator lint_off UNUSEDSIGNAL
    // pad columns of the last tile are written as zero and never read
    logic [ PadWidth-1:0] read_data;
    // verilator lint_on UNUSEDSIGNAL

    // address split
    assign tile_addr  = TileAddrW'(ram_addr_i);
    assign tile_wdata = PadWidth'(ram_wdata_i);

    if (Rows > 1) begin : g_rows
      assign tile_row = RowW'(ram_addr_i[ADDR_W-1:TileAddrW]);
    end else begin : g_one_row
      assign tile_row = '0;
    end

    assign read_issue = ram_en_i && !ram_we_i;

    // tiles
    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic tile_ce;

      assign tile_ce = ram_en_i && tile_row == RowW'(row);

      for (genvar col = 0; col < Cols; col++) begin : g_col
        logic [TileWidth-1:0] tile_wd;
        logic [TileWidth-1:0] tile_rd;

        assign tile_wd = tile_wdata[col*TileWidth+:TileWidth];
        assign tile_rdata[row][col*TileWidth+:TileWidth] = tile_rd;

        case (Macro)
          0: begin : g_64x21
            fakeram7_64x21 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (ram_we_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wd),
                .rd_out (tile_rd)
            );
          end
          1: begin : g_64x25
            fakeram7_64x25 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (ram_we_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wd),
                .rd_out (tile_rd)
            );
          end
          2: begin : g_64x28
            fakeram7_64x28 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (ram_we_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wd),
                .rd_out (tile_rd)
            );
          end
          3: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (ram_we_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wd),
                .rd_out (tile_rd)
            );
          end
          4: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (ram_we_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wd),
                .rd_out (tile_rd)
            );
          end
          5: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (ram_we_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wd),
                .rd_out (tile_rd)
            );
          end
          6: begin : g_256x34
            fakeram7_256x34 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (ram_we_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wd),
                .rd_out (tile_rd)
            );
          end
          7: begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (ram_we_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wd),
                .rd_out (tile_rd)
            );
          end
          default:
          begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (tile_ce),
                .we_in  (ram_we_i),
                .addr_in(tile_addr),
                .wd_in  (tile_wd),
                .rd_out (tile_rd)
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
    // There is no reset port. The flag is loaded on every clock, so it is known one
    // clock after the enable is.
    always_ff @(posedge clk) begin
      read_fresh_q <= read_issue;
    end

    if (OUTPUT_REG) begin : g_output_reg
      logic [RowW-1:0] read_row_q;
      logic [Rows-1:0][PadWidth-1:0] tile_output_q;

      // macro output registers
      // Every tile's word is registered beside the tile, and the tile of the read is picked
      // from these registers a cycle later, so no macro output drives the depth select.
      always_ff @(posedge clk) begin
        if (read_issue) begin
          read_row_q <= tile_row;
        end
      end

      for (genvar row = 0; row < Rows; row++) begin : g_output_row
        always_ff @(posedge clk) begin
          if (read_fresh_q && (read_row_q == RowW'(row))) begin
            tile_output_q[row] <= tile_rdata[row];
          end
        end
      end

      if (Rows > 1) begin : g_output_rows
        logic [RowW-1:0] output_row_q;
        logic [PadWidth-1:0] output_word[RowSpan];

        // rows past the last read as zero, as on the direct path
        for (genvar row = 0; row < RowSpan; row++) begin : g_output_word
          if (row < Rows) begin : g_used
            assign output_word[row] = tile_output_q[row];
          end else begin : g_spare
            assign output_word[row] = '0;
          end
        end

        always_ff @(posedge clk) begin
          if (read_fresh_q) begin
            output_row_q <= read_row_q;
          end
        end

        assign read_data = output_word[output_row_q];
      end else begin : g_output_one_row
        assign read_data = tile_output_q[0];
      end

      assign ram_rdata_o = read_data[WIDTH-1:0];
    end else begin : g_read_direct
      logic [WIDTH-1:0] read_hold_q;

      // read data hold
      // The macro output is only valid in the cycle after a read, so the word is kept
      // here for the cycles after it.
      if (Rows > 1) begin : g_read_rows
        logic [RowW-1:0] read_row_q;

        always_ff @(posedge clk) begin
          if (read_issue) begin
            read_row_q <= tile_row;
          end
        end

        assign read_data = tile_rdata[read_row_q];
      end else begin : g_read_one_row
        assign read_data = tile_rdata[0];
      end

      always_ff @(posedge clk) begin
        if (read_fresh_q) begin
          read_hold_q <= read_data[WIDTH-1:0];
        end
      end

      assign ram_rdata_o = read_fresh_q ? read_data[WIDTH-1:0] : read_hold_q;

    end

  end

endmodule
