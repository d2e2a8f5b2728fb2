module mbst_dump_axi #(
    localparam int AXI_ADDR_W = mbst_pkg::AXI_ADDR_W,
    localparam int AXI_DATA_W = mbst_pkg::AXI_DATA_W,
    localparam int WORD_W = 2 * AXI_DATA_W,
    localparam int OUTSTANDING_W = $clog2(mbst_pkg::DUMP_MAX_OUTSTANDING + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // burst requests
    input logic i_issue,
    input logic [AXI_ADDR_W-1:0] i_issue_addr,
    input logic [3:0] i_issue_len,
    input logic i_issue_header,
    output logic o_issue_ready,
    output logic [OUTSTANDING_W-1:0] o_outstanding,

    // header beats and FIFO head
    input logic [mbst_pkg::DUMP_HEADER_BEATS-1:0][AXI_DATA_W-1:0] i_header,
    input logic i_fifo_valid,
    input logic [WORD_W-1:0] i_fifo_data,
    output logic o_fifo_pop,

    // channel events
    output logic o_word_sent,
    output logic o_response,
    output logic o_response_error,
    output logic o_waiting,

    // AXI write channels
    output logic o_awvalid,
    input logic i_awready,
    output logic [AXI_ADDR_W-1:0] o_awaddr,
    output logic [7:0] o_awlen,
    output logic o_wvalid,
    input logic i_wready,
    output logic [AXI_DATA_W-1:0] o_wdata,
    output logic o_wlast,
    input logic i_bvalid,
    output logic o_bready,
    input logic [1:0] i_bresp
);

  import mbst_pkg::*;

  localparam int QUEUE_W = $clog2(DUMP_MAX_OUTSTANDING);
  localparam logic [1:0] RESP_OKAY = 2'b00;

  typedef struct packed {
    logic header;
    logic [3:0] len;
  } burst_t;

  // address channel
  logic awvalid_r;
  logic [AXI_ADDR_W-1:0] awaddr_r;
  logic [3:0] awlen_r;
  logic aw_handshake;
  logic [OUTSTANDING_W-1:0] outstanding_r;

  // bursts whose data is not yet loaded, the current one at the head
  burst_t [DUMP_MAX_OUTSTANDING-1:0] queue_r;
  logic [QUEUE_W-1:0] queue_write_r;
  logic [QUEUE_W-1:0] queue_read_r;
  logic [OUTSTANDING_W-1:0] queue_count_r;
  burst_t head;
  logic [3:0] beat_r;

  // data channel
  logic wvalid_r;
  logic [AXI_DATA_W-1:0] wdata_r;
  logic wlast_r;
  logic wword_r;
  logic w_handshake;
  logic load;
  logic load_last;
  logic [AXI_DATA_W-1:0] load_data;

  // response channel
  logic bready_r;
  logic b_handshake;

  assign aw_handshake = awvalid_r && i_awready;
  assign w_handshake = wvalid_r && i_wready;
  assign b_handshake = i_bvalid && bready_r;
  assign o_issue_ready = !awvalid_r && (outstanding_r < OUTSTANDING_W'(DUMP_MAX_OUTSTANDING));

  // beat selection
  assign head = queue_r[queue_read_r];
  assign load = (queue_count_r != '0) && (!wvalid_r || i_wready) && (head.header || i_fifo_valid);
  assign load_last = beat_r == head.len;

  always_comb begin
    if (head.header) begin
      load_data = i_header[beat_r[1:0]];
    end else if (beat_r[0]) begin
      load_data = i_fifo_data[WORD_W-1:AXI_DATA_W];
    end else begin
      load_data = i_fifo_data[AXI_DATA_W-1:0];
    end
  end

  assign o_fifo_pop = load && !head.header && beat_r[0];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      awvalid_r <= 1'b0;
      awaddr_r <= '0;
      awlen_r <= '0;
      outstanding_r <= '0;
      queue_write_r <= '0;
      queue_read_r <= '0;
      queue_count_r <= '0;
      beat_r <= '0;
      wvalid_r <= 1'b0;
      wdata_r <= '0;
      wlast_r <= 1'b0;
      wword_r <= 1'b0;
      bready_r <= 1'b0;
    end else begin
      bready_r <= 1'b1;

      // address
      if (aw_handshake) begin
        awvalid_r <= 1'b0;
      end
      if (i_issue) begin
        awvalid_r <= 1'b1;
        awaddr_r <= i_issue_addr;
        awlen_r <= i_issue_len;
        queue_write_r <= queue_write_r + 1'b1;
      end
      outstanding_r <= outstanding_r + OUTSTANDING_W'(i_issue) - OUTSTANDING_W'(b_handshake);

      // data
      if (w_handshake) begin
        wvalid_r <= 1'b0;
      end
      if (load) begin
        wvalid_r <= 1'b1;
        wdata_r  <= load_data;
        wlast_r  <= load_last;
        wword_r  <= !head.header && beat_r[0];
        beat_r   <= load_last ? '0 : beat_r + 1'b1;
        if (load_last) begin
          queue_read_r <= queue_read_r + 1'b1;
        end
      end
      queue_count_r <= queue_count_r + OUTSTANDING_W'(i_issue) - OUTSTANDING_W'(load && load_last);
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_issue) begin
      queue_r[queue_write_r] <= '{header: i_issue_header, len: i_issue_len};
    end
  end

  // a cycle with a burst outstanding and no handshake on any channel
  assign o_waiting = (outstanding_r != '0) && !(aw_handshake || w_handshake || b_handshake);
  assign o_outstanding = outstanding_r;
  assign o_word_sent = w_handshake && wword_r;
  assign o_response = b_handshake;
  assign o_response_error = b_handshake && (i_bresp != RESP_OKAY);

  assign o_awvalid = awvalid_r;
  assign o_awaddr = awaddr_r;
  assign o_awlen = 8'(awlen_r);
  assign o_wvalid = wvalid_r;
  assign o_wdata = wdata_r;
  assign o_wlast = wlast_r;
  assign o_bready = bready_r;

`ifndef SYNTHESIS
  default clocking assert_clock @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  localparam int CHECK_DEPTH = 8;
  localparam int CHECK_W = $clog2(CHECK_DEPTH);
  localparam int PAGE_BYTES = 4096;
  localparam int BEAT_BYTES = AXI_DATA_W / 8;

  logic [CHECK_DEPTH-1:0][7:0] check_len_r;
  logic [CHECK_W:0] check_aw_r;
  logic [CHECK_W:0] check_w_burst_r;
  logic [7:0] check_w_beat_r;
  logic [7:0] check_len;
  logic check_addressed;
  logic [OUTSTANDING_W:0] check_aw_open_r;
  logic [OUTSTANDING_W:0] check_w_open_r;
  logic [CHECK_W:0] check_gap;

  // Bursts are numbered in address order. The data of burst n may go out while its address
  // waits for ready, never before the address is presented, so the data channel is at most
  // one burst ahead of the address handshakes.
  assign check_addressed = check_w_burst_r != check_aw_r;
  assign check_gap = check_aw_r - check_w_burst_r;
  assign check_len = check_addressed ? check_len_r[check_w_burst_r[CHECK_W-1:0]] : o_awlen;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_aw_r <= '0;
      check_w_burst_r <= '0;
      check_w_beat_r <= '0;
      check_aw_open_r <= '0;
      check_w_open_r <= '0;
    end else begin
      if (o_awvalid && i_awready) begin
        check_len_r[check_aw_r[CHECK_W-1:0]] <= o_awlen;
        check_aw_r <= check_aw_r + 1'b1;
      end
      if (o_wvalid && i_wready) begin
        check_w_beat_r <= o_wlast ? '0 : check_w_beat_r + 1'b1;
        if (o_wlast) begin
          check_w_burst_r <= check_w_burst_r + 1'b1;
        end
      end
      check_aw_open_r <= check_aw_open_r + (OUTSTANDING_W + 1)'(o_awvalid && i_awready) -
                         (OUTSTANDING_W + 1)'(i_bvalid && o_bready);
      check_w_open_r <= check_w_open_r + (OUTSTANDING_W + 1)'(o_wvalid && i_wready && o_wlast) -
                        (OUTSTANDING_W + 1)'(i_bvalid && o_bready);
    end
  end

  // address channel
  assert property (o_awvalid && !i_awready |=> o_awvalid && $stable(o_awaddr) && $stable(o_awlen));
  assert property (o_awvalid |-> o_awlen < 8'(DUMP_BURST_BEATS));
  assert property (o_awvalid |-> o_awaddr[2:0] == '0);
  assert property (o_awvalid |->
    32'(o_awaddr[11:0]) + (32'(o_awlen) + 1) * BEAT_BYTES <= PAGE_BYTES);

  // beats per burst equal its length, with WLAST on the last beat only
  assert property (o_wvalid && !i_wready |=> o_wvalid && $stable(o_wdata) && $stable(o_wlast));
  assert property (o_wvalid |-> check_addressed || o_awvalid);
  assert property (o_wvalid |-> o_wlast == (check_w_beat_r == check_len));
  assert property (o_wvalid |-> check_w_beat_r <= check_len);

  // responses only for bursts whose address and data are complete
  assume property (i_bvalid |-> check_aw_open_r != '0 && check_w_open_r != '0);

  // bursts outstanding
  assert property (outstanding_r <= OUTSTANDING_W'(DUMP_MAX_OUTSTANDING));
  assert property (i_issue |-> o_issue_ready);
  assert property (i_issue |-> i_issue_header || i_issue_len[0]);
  assert property (queue_count_r <= outstanding_r);
  assert property ((32'(check_gap) <= DUMP_MAX_OUTSTANDING) || (check_gap == '1));

  // no valid in the first cycle after reset
  assert property ($past(!i_rst_n) |-> !o_awvalid && !o_wvalid);
  assert property ($past(i_rst_n) |-> o_bready);
`endif

endmodule
