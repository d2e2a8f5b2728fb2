module mbst_boot_fallback
  import mbst_pkg::*;
#(
    parameter bit OSC_EN = 1'b1,
    parameter int MEM_ADDR_WIDTH = mbst_pkg::MEM_ADDR_WIDTH
) (
    input  logic       [$clog2(NUM_GROUPS+1)-1:0] i_index,
    output test_desc_t                            o_desc
);

  localparam logic [WDOG_W-1:0] FALLBACK_WATCHDOG = '1;
  localparam logic [WINDOW_W-1:0] TRACE_WINDOW = WINDOW_W'(1024);
  localparam logic [7:0] TRACE_SAMPLES = 8'd3;
  localparam logic [3:0] MARCH_COLUMN_BITS = 4'd2;

  always_comb begin
    o_desc = '0;
    o_desc.common.offline = 1'b1;
    o_desc.common.weight = WEIGHT_W'(1);
    o_desc.common.watchdog = FALLBACK_WATCHDOG;

    if (OSC_EN && (32'(i_index) == NUM_GROUPS)) begin
      // oscillator trace, fails only on an invalid window
      o_desc.common.kind = KIND_TRACE;
      o_desc.fields.trace.window = TRACE_WINDOW;
      o_desc.fields.trace.samples = TRACE_SAMPLES;
      o_desc.fields.trace.osc_low = '0;
      o_desc.fields.trace.osc_high = '1;
      o_desc.fields.trace.pll_low = '0;
      o_desc.fields.trace.pll_high = '1;
    end else begin
      // every macro of the group under the built-in program of its class
      o_desc.common.kind = KIND_MBIST;
      o_desc.common.target = PART_W'(i_index);
      o_desc.fields.mbist.builtin_program = 1'b1;
      o_desc.fields.mbist.first_macro = '0;
      o_desc.fields.mbist.last_macro = MACRO_W'(GROUP_MACROS - 1);
      o_desc.fields.mbist.address_bits = 4'(MEM_ADDR_WIDTH);
      o_desc.fields.mbist.column_bits = MARCH_COLUMN_BITS;
      o_desc.fields.mbist.fast_row = 1'b0;
      o_desc.fields.mbist.background = BG_SOLID;
      o_desc.fields.mbist.data_width = BIT_W'(MEM_DATA_WIDTH);
      o_desc.fields.mbist.read_latency = 2'd1;
      o_desc.fields.mbist.repair_enable = 1'b0;
    end
  end

endmodule
