module mbst_boot_axi
  import mbst_pkg::*;
#(
    parameter logic [AXI_ADDR_W-1:0] FLASH_BASE = '0,
    parameter int RECORD_SLOTS = 8,
    parameter int UNIT_COUNT_W = 9
) (
    input  logic                    i_clk,
    input  logic                    i_rst_n,
    output logic                    o_arvalid,
    input  logic                    i_arready,
    output logic [    AXI_ID_W-1:0] o_arid,
    output logic [  AXI_ADDR_W-1:0] o_araddr,
    output logic [             7:0] o_arlen,
    output logic [             2:0] o_arsize,
    output logic [             1:0] o_arburst,
    output logic                    o_arlock,
    output logic [             3:0] o_arcache,
    output logic [             2:0] o_arprot,
    input  logic                    i_rvalid,
    output logic                    o_rready,
    input  logic [    AXI_ID_W-1:0] i_rid,
    input  logic [  AXI_DATA_W-1:0] i_rdata,
    input  logic [             1:0] i_rresp,
    input  logic                    i_rlast,
    input  logic                    i_enable,
    input  logic                    i_records_start,
    input  logic [UNIT_COUNT_W-1:0] i_unit_count,
    input  logic                    i_record_pop,
    output logic                    o_beat_valid,
    output logic [  AXI_DATA_W-1:0] o_beat_data,
    output logic                    o_beat_error
);

  localparam int BEAT_BYTES = AXI_DATA_W / 8;
  localparam int BEAT_SHIFT = $clog2(BEAT_BYTES);
  localparam int PAGE_BYTES = 4096;
  localparam int PAGE_W = $clog2(PAGE_BYTES);
  localparam int PAGE_BEATS = PAGE_BYTES / BEAT_BYTES;
  localparam int MAX_BURST_BEATS = 16;
  localparam int BURST_W = $clog2(MAX_BURST_BEATS + 1);
  localparam int RECORD_SHIFT = $clog2(RECORD_BEATS);
  localparam int LEFT_W = UNIT_COUNT_W + RECORD_SHIFT;
  localparam int PAGE_LEFT_W = $clog2(PAGE_BEATS + 1);
  localparam int CREDIT_W = $clog2(RECORD_SLOTS + 1);
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] BURST_INCR = 2'b01;

  logic [ AXI_ADDR_W-1:0] plan_addr_r;
  logic [     LEFT_W-1:0] plan_left_r;
  logic [    BURST_W-1:0] plan_len_r;
  logic                   plan_ready_r;
  logic                   records_phase_r;
  logic [   CREDIT_W-1:0] reserved_r;
  logic                   arvalid_r;
  logic [ AXI_ADDR_W-1:0] araddr_r;
  logic [            7:0] arlen_r;
  logic [    BURST_W-1:0] beats_left_r;
  logic                   rready_r;

  // burst length
  // The length is planned a cycle ahead from the registered address, so the
  // page arithmetic and the 32-bit address add sit in separate cycles.
  logic [PAGE_LEFT_W-1:0] page_left;
  logic [    BURST_W-1:0] plan_len;
  logic [   CREDIT_W-1:0] burst_records;
  logic                   issue;
  logic                   ar_handshake;

  always_comb begin
    page_left = PAGE_LEFT_W'(PAGE_BEATS) - PAGE_LEFT_W'(plan_addr_r[PAGE_W-1:BEAT_SHIFT]);
    plan_len  = BURST_W'(MAX_BURST_BEATS);
    if (plan_left_r < LEFT_W'(plan_len)) begin
      plan_len = BURST_W'(plan_left_r);
    end
    if (page_left < PAGE_LEFT_W'(plan_len)) begin
      plan_len = BURST_W'(page_left);
    end
  end

  // Header bursts reserve no record slot. Record and seed block bursts are
  // whole units, because the image and every page boundary are unit aligned.
  assign burst_records = records_phase_r ? CREDIT_W'(plan_len_r >> RECORD_SHIFT) : '0;

  assign issue = plan_ready_r && !arvalid_r && (beats_left_r == '0) && i_enable
      && ((CREDIT_W + 1)'(reserved_r) + (CREDIT_W + 1)'(burst_records) <= (CREDIT_W + 1)'(RECORD_SLOTS));
  assign ar_handshake = arvalid_r && i_arready;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      plan_addr_r     <= FLASH_BASE;
      plan_left_r     <= LEFT_W'(RECORD_BEATS);
      plan_len_r      <= '0;
      plan_ready_r    <= 1'b0;
      records_phase_r <= 1'b0;
    end else begin
      if (issue) begin
        plan_addr_r  <= plan_addr_r + (AXI_ADDR_W'(plan_len_r) << BEAT_SHIFT);
        plan_left_r  <= plan_left_r - LEFT_W'(plan_len_r);
        plan_ready_r <= 1'b0;
      end else if (!plan_ready_r && (plan_left_r != '0)) begin
        plan_len_r   <= plan_len;
        plan_ready_r <= 1'b1;
      end

      if (i_records_start) begin
        plan_left_r     <= LEFT_W'(i_unit_count) << RECORD_SHIFT;
        records_phase_r <= 1'b1;
      end
    end
  end

  // record slot credit
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reserved_r <= '0;
    end else begin
      reserved_r <= reserved_r + (issue ? burst_records : '0) - CREDIT_W'(i_record_pop);
    end
  end

  // read address
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arvalid_r <= 1'b0;
    end else if (issue) begin
      arvalid_r <= 1'b1;
    end else if (ar_handshake) begin
      arvalid_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (issue) begin
      araddr_r <= plan_addr_r;
      arlen_r  <= 8'(plan_len_r) - 8'd1;
    end
  end

  assign o_arvalid = arvalid_r;
  assign o_arid = '0;
  assign o_araddr = araddr_r;
  assign o_arlen = arlen_r;
  assign o_arsize = 3'(BEAT_SHIFT);
  assign o_arburst = BURST_INCR;
  assign o_arlock = 1'b0;
  assign o_arcache = '0;
  assign o_arprot = '0;

  // read data
  logic                  beat_valid_r;
  logic [AXI_DATA_W-1:0] rdata_r;
  logic [           1:0] rresp_r;
  logic                  rlast_r;
  logic [  AXI_ID_W-1:0] rid_r;
  logic                  beat_expected;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      rready_r     <= 1'b0;
      beat_valid_r <= 1'b0;
    end else begin
      rready_r     <= 1'b1;
      beat_valid_r <= i_rvalid && rready_r && i_enable;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_rvalid && rready_r) begin
      rdata_r <= i_rdata;
      rresp_r <= i_rresp;
      rlast_r <= i_rlast;
      rid_r   <= i_rid;
    end
  end

  assign o_rready = rready_r;

  // burst tracking
  assign beat_expected = beats_left_r != '0;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beats_left_r <= '0;
    end else if (ar_handshake) begin
      beats_left_r <= BURST_W'(arlen_r) + BURST_W'(1);
    end else if (beat_valid_r && beat_expected) begin
      beats_left_r <= beats_left_r - BURST_W'(1);
    end
  end

  assign o_beat_valid = beat_valid_r;
  assign o_beat_data = rdata_r;
  assign o_beat_error = !beat_expected
      || (rresp_r != RESP_OKAY)
      || (rid_r != '0)
      || (rlast_r != (beats_left_r == BURST_W'(1)));

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_arvalid && !i_arready |=> o_arvalid && $stable(
      o_araddr
  ) && $stable(
      o_arlen
  ))
  else $error("axi: read address dropped or changed before arready");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_arvalid |-> (32'(o_arlen) < MAX_BURST_BEATS) && (o_araddr[BEAT_SHIFT-1:0] == '0))
  else $error("axi: burst too long or unaligned");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_arvalid |-> 32'(o_araddr[PAGE_W-1:0]) + ((32'(o_arlen) + 1) << BEAT_SHIFT) <= PAGE_BYTES)
  else $error("axi: burst crosses a 4 KB boundary");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) 32'(reserved_r) <= RECORD_SLOTS)
  else $error("axi: more records reserved than slots");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_record_pop |-> reserved_r != '0)
  else $error("axi: record released without a reservation");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_records_start |-> !plan_ready_r && (plan_left_r == '0) && !records_phase_r)
  else $error("axi: records started before the header burst was issued");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(i_rst_n) |-> o_rready)
  else $error("axi: rready low after reset");
`endif

endmodule
