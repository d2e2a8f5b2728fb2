module mbst_ram_1p #(
    parameter int WIDTH = 64,
    parameter int DEPTH = 256
) (
    input  logic                     i_clk,
    input  logic                     i_en,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_addr,
    input  logic [        WIDTH-1:0] i_wdata,
    output logic [        WIDTH-1:0] o_rdata
);

`ifdef MBST_ASAP7_MACROS
  // macro shapes
  localparam mbst_pkg::macro_table_t MACRO_TABLE = '{
      0: '{depth: 64, width: 256},
      1: '{depth: 128, width: 64},
      2: '{depth: 256, width: 32},
      3: '{depth: 256, width: 64},
      4: '{depth: 256, width: 128},
      default: '0
  };

  localparam bit USE_MACROS = WIDTH * DEPTH > 4096;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (!USE_MACROS) begin : g_array
    logic [WIDTH-1:0] mem_r[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_en && i_we) begin
        mem_r[i_addr] <= i_wdata;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_en && !i_we) begin
        o_rdata <= mem_r[i_addr];
      end
    end
  end else begin : g_macros
`ifdef MBST_ASAP7_MACROS
    localparam int ADDR_WIDTH = $clog2(DEPTH);
    localparam int KIND = mbst_pkg::pick_ram_macro(MACRO_TABLE, DEPTH, WIDTH);
    localparam int MACRO_DEPTH = MACRO_TABLE[KIND].depth;
    localparam int MACRO_WIDTH = MACRO_TABLE[KIND].width;
    localparam int MACRO_ADDR_WIDTH = $clog2(MACRO_DEPTH);
    localparam int ROWS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
    localparam int COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int ROW_WIDTH = ROWS > 1 ? $clog2(ROWS) : 1;

    logic [MACRO_ADDR_WIDTH-1:0] macro_addr;
    logic [       ROW_WIDTH-1:0] row;
    logic [COLS*MACRO_WIDTH-1:0] wdata_padded;
    logic [COLS*MACRO_WIDTH-1:0] row_rdata    [ROWS];
    logic [COLS*MACRO_WIDTH-1:0] rdata_padded;
    logic                        read_r;
    logic [       ROW_WIDTH-1:0] read_row_r;
    logic [           WIDTH-1:0] hold_r;

    // address split
    if (ROWS > 1) begin : g_rows
      assign row        = i_addr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
      assign macro_addr = i_addr[MACRO_ADDR_WIDTH-1:0];
    end else begin : g_one_row
      assign row        = '0;
      assign macro_addr = MACRO_ADDR_WIDTH'(i_addr);
    end

    assign wdata_padded = (COLS * MACRO_WIDTH)'(i_wdata);

    // macro array
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic select;

      assign select = i_en && (row == ROW_WIDTH'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        case (KIND)
          0: begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (i_clk),
                .ce_in  (select),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          1: begin : g_128x64
            fakeram7_128x64 u_macro (
                .clk    (i_clk),
                .ce_in  (select),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          2: begin : g_256x32
            fakeram7_256x32 u_macro (
                .clk    (i_clk),
                .ce_in  (select),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          3: begin : g_256x64
            fakeram_256x64 u_macro (
                .clk    (i_clk),
                .ce_in  (select),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          default:
          begin : g_256x128
            fakeram_256x128 u_macro (
                .clk    (i_clk),
                .ce_in  (select),
                .we_in  (i_we),
                .addr_in(macro_addr),
                .wd_in  (wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
        endcase
      end
    end

    // read data hold
    // The macro output is not defined after a write or an idle cycle, so the
    // last read word is held here to keep the behaviour of the array.
    always_ff @(posedge i_clk) begin
      read_r <= i_en && !i_we;
      if (i_en && !i_we) begin
        read_row_r <= row;
      end
      hold_r <= o_rdata;
    end

    assign rdata_padded = row_rdata[read_row_r];
    assign o_rdata      = read_r ? rdata_padded[WIDTH-1:0] : hold_r;
`endif
  end

  // parameter checks
  if (WIDTH < 1) begin : g_width_check
    $error("mbst_ram_1p: WIDTH must be at least 1");
  end
  if (DEPTH < 2) begin : g_depth_check
    $error("mbst_ram_1p: DEPTH must be at least 2");
  end

endmodule
