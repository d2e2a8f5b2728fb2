module mbst_march_fifo #(
    parameter int WIDTH = 8,
    parameter int CAPACITY = 12,
    localparam int COUNT_W = $clog2(CAPACITY + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_push,
    input logic [WIDTH-1:0] i_data,
    output logic o_valid,
    input logic i_ready,
    output logic [WIDTH-1:0] o_data,
    output logic [COUNT_W-1:0] o_count
);

  localparam int DEPTH = 1 << $clog2(CAPACITY);
  localparam int PTR_W = $clog2(DEPTH);

  logic [PTR_W-1:0] write_ptr_r;
  logic [PTR_W-1:0] read_ptr_r;
  logic [COUNT_W-1:0] ram_count_r;
  logic [COUNT_W-1:0] count_r;
  logic head_valid_r;
  logic [WIDTH-1:0] head_r;
  logic pending_r;
  logic [WIDTH-1:0] ram_rdata;
  logic pop;
  logic out_free;
  logic ram_read;
  logic ram_write;
  logic bypass;

  // output position
  // The word read from the RAM is presented straight from the RAM output in
  // the cycle after the read, so the queue streams one entry per cycle.
  assign o_valid = head_valid_r || pending_r;
  assign o_data = pending_r ? ram_rdata : head_r;
  assign o_count = count_r;
  assign pop = o_valid && i_ready;
  assign out_free = (!head_valid_r && !pending_r) || pop;

  // RAM traffic
  assign ram_read = (ram_count_r != '0) && out_free;
  assign bypass = i_push && (ram_count_r == '0) && out_free;
  assign ram_write = i_push && !bypass;

  mbst_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .i_clk(i_clk),
      .i_we(ram_write),
      .i_waddr(write_ptr_r),
      .i_wdata(i_data),
      .i_re(ram_read),
      .i_raddr(read_ptr_r),
      .o_rdata(ram_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_ptr_r <= '0;
      read_ptr_r <= '0;
      ram_count_r <= '0;
      count_r <= '0;
      head_valid_r <= 1'b0;
      pending_r <= 1'b0;
    end else begin
      if (ram_write) begin
        write_ptr_r <= write_ptr_r + 1'b1;
      end
      if (ram_read) begin
        read_ptr_r <= read_ptr_r + 1'b1;
      end
      ram_count_r <= ram_count_r + COUNT_W'(ram_write) - COUNT_W'(ram_read);
      count_r <= count_r + COUNT_W'(i_push) - COUNT_W'(pop);
      pending_r <= ram_read;
      if (pending_r && !pop) begin
        head_valid_r <= 1'b1;
      end else if (bypass) begin
        head_valid_r <= 1'b1;
      end else if (pop) begin
        head_valid_r <= 1'b0;
      end
    end
  end

  // head register
  always_ff @(posedge i_clk) begin
    if (pending_r && !pop) begin
      head_r <= ram_rdata;
    end else if (bypass) begin
      head_r <= i_data;
    end
  end

`ifndef SYNTHESIS
  // queue checks
  a_no_push_full :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_push |-> (count_r < COUNT_W'(CAPACITY)))
  else $error("mbst_march_fifo: push into a full queue");

  a_no_pop_empty :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_ready && o_valid |-> count_r != '0)
  else $error("mbst_march_fifo: pop from an empty queue");

  a_head_exclusive :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(head_valid_r && pending_r))
  else $error("mbst_march_fifo: head register and RAM output both valid");

  a_count_match :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    count_r == ram_count_r + COUNT_W'(head_valid_r) + COUNT_W'(pending_r))
  else $error("mbst_march_fifo: entry count lost");

  a_hold_head :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_valid && !i_ready |=> o_valid && $stable(
      o_data
  ))
  else $error("mbst_march_fifo: head changed while not taken");
`endif

endmodule
