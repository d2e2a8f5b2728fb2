module mbst_ram_1r1w #(
    parameter int WIDTH = 128,
    parameter int DEPTH = 64
) (
    input  logic                     i_clk,
    input  logic                     i_we,
    input  logic [$clog2(DEPTH)-1:0] i_waddr,
    input  logic [        WIDTH-1:0] i_wdata,
    input  logic                     i_re,
    input  logic [$clog2(DEPTH)-1:0] i_raddr,
    output logic [        WIDTH-1:0] o_rdata
);

`ifdef MBST_ASAP7_MACROS
  // register file shapes
  localparam mbst_pkg::macro_table_t MACRO_TABLE = '{
      0: '{depth: 32, width: 46},
      1: '{depth: 64, width: 64},
      2: '{depth: 128, width: 64},
      default: '0
  };

  localparam bit USE_MACROS = WIDTH * DEPTH > 4096;
`else
  localparam bit USE_MACROS = 1'b0;
`endif

  if (!USE_MACROS) begin : g_array
    logic [WIDTH-1:0] mem_r[DEPTH];

    always_ff @(posedge i_clk) begin
      if (i_we) begin
        mem_r[i_waddr] <= i_wdata;
      end
    end

    always_ff @(posedge i_clk) begin
      if (i_re) begin
        o_rdata <= mem_r[i_raddr];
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

    logic [MACRO_ADDR_WIDTH-1:0] macro_waddr;
    logic [MACRO_ADDR_WIDTH-1:0] macro_raddr;
    logic [       ROW_WIDTH-1:0] write_row;
    logic [       ROW_WIDTH-1:0] read_row;
    logic [COLS*MACRO_WIDTH-1:0] wdata_padded;
    logic [COLS*MACRO_WIDTH-1:0] row_rdata    [ROWS];
    logic [COLS*MACRO_WIDTH-1:0] rdata_padded;
    logic                        read_r;
    logic [       ROW_WIDTH-1:0] read_row_r;
    logic [           WIDTH-1:0] hold_r;

    // address split
    if (ROWS > 1) begin : g_rows
      assign write_row   = i_waddr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
      assign read_row    = i_raddr[ADDR_WIDTH-1:MACRO_ADDR_WIDTH];
      assign macro_waddr = i_waddr[MACRO_ADDR_WIDTH-1:0];
      assign macro_raddr = i_raddr[MACRO_ADDR_WIDTH-1:0];
    end else begin : g_one_row
      assign write_row   = '0;
      assign read_row    = '0;
      assign macro_waddr = MACRO_ADDR_WIDTH'(i_waddr);
      assign macro_raddr = MACRO_ADDR_WIDTH'(i_raddr);
    end

    assign wdata_padded = (COLS * MACRO_WIDTH)'(i_wdata);

    // macro array
    // A read of the word written in the same cycle relies on the register
    // file returning the old word, as the platform model does.
    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic write_select;
      logic read_select;

      assign write_select = i_we && (write_row == ROW_WIDTH'(r));
      assign read_select  = i_re && (read_row == ROW_WIDTH'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        case (KIND)
          0: begin : g_32x46
            fakeregfile_32x46 u_macro (
                .wclk     (i_clk),
                .wen_in   (write_select),
                .waddr_in (macro_waddr),
                .wdata_in (wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ('1),
                .rclk     (i_clk),
                .ren_in   (read_select),
                .raddr_in (macro_raddr),
                .rdata_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          1: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .wclk     (i_clk),
                .wen_in   (write_select),
                .waddr_in (macro_waddr),
                .wdata_in (wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ('1),
                .rclk     (i_clk),
                .ren_in   (read_select),
                .raddr_in (macro_raddr),
                .rdata_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
          default:
          begin : g_128x64
            fakeregfile_128x64 u_macro (
                .wclk     (i_clk),
                .wen_in   (write_select),
                .waddr_in (macro_waddr),
                .wdata_in (wdata_padded[c*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ('1),
                .rclk     (i_clk),
                .ren_in   (read_select),
                .raddr_in (macro_raddr),
                .rdata_out(row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
        endcase
      end
    end

    // read data hold
    // The macro output is not defined after a cycle without a read, so the
    // last read word is held here to keep the behaviour of the array.
    always_ff @(posedge i_clk) begin
      read_r <= i_re;
      if (i_re) begin
        read_row_r <= read_row;
      end
      hold_r <= o_rdata;
    end

    assign rdata_padded = row_rdata[read_row_r];
    assign o_rdata      = read_r ? rdata_padded[WIDTH-1:0] : hold_r;
`endif
  end

  // parameter checks
  if (WIDTH < 1) begin : g_width_check
    $error("mbst_ram_1r1w: WIDTH must be at least 1");
  end
  if (DEPTH < 2) begin : g_depth_check
    $error("mbst_ram_1r1w: DEPTH must be at least 2");
  end

endmodule
