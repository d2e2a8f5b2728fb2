module mbst_dump_fifo #(
    parameter  int WIDTH   = 128,
    parameter  int DEPTH   = 32,
    localparam int COUNT_W = $clog2(DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_flush,
    input logic i_push,
    input logic [WIDTH-1:0] i_data,
    output logic o_valid,
    input logic i_pop,
    output logic [WIDTH-1:0] o_data,
    output logic [COUNT_W-1:0] o_count
);

  localparam int PTR_W = $clog2(DEPTH);

  logic [PTR_W-1:0] write_ptr_r;
  logic [PTR_W-1:0] read_ptr_r;
  logic [COUNT_W-1:0] ram_count_r;
  logic [COUNT_W-1:0] count_r;
  logic head_valid_r;
  logic [WIDTH-1:0] head_r;
  logic pending_r;
  logic [WIDTH-1:0] ram_rdata;
  logic out_free;
  logic ram_read;

  // output position, straight from the RAM in the cycle after its read
  assign o_valid  = head_valid_r || pending_r;
  assign o_data   = pending_r ? ram_rdata : head_r;
  assign o_count  = count_r;
  assign out_free = !o_valid || i_pop;
  assign ram_read = (ram_count_r != '0) && out_free && !i_flush;

  mbst_ram_1r1w #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_ram (
      .i_clk(i_clk),
      .i_we(i_push),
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
    end else if (i_flush) begin
      write_ptr_r <= '0;
      read_ptr_r <= '0;
      ram_count_r <= '0;
      count_r <= '0;
      head_valid_r <= 1'b0;
      pending_r <= 1'b0;
    end else begin
      if (i_push) begin
        write_ptr_r <= write_ptr_r + 1'b1;
      end
      if (ram_read) begin
        read_ptr_r <= read_ptr_r + 1'b1;
      end
      ram_count_r <= ram_count_r + COUNT_W'(i_push) - COUNT_W'(ram_read);
      count_r <= count_r + COUNT_W'(i_push) - COUNT_W'(i_pop);
      pending_r <= ram_read;
      head_valid_r <= o_valid && !i_pop;
    end
  end

  // head register
  always_ff @(posedge i_clk) begin
    if (pending_r && !i_pop) begin
      head_r <= ram_rdata;
    end
  end

`ifndef SYNTHESIS
  default clocking assert_clock @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // never overflows or underflows
  assert property (i_push |-> count_r < COUNT_W'(DEPTH));
  assert property (i_pop |-> o_valid);
  assert property (i_flush |-> !i_push && !i_pop);
  assert property (!(head_valid_r && pending_r));
  assert property (count_r == ram_count_r + COUNT_W'(head_valid_r) + COUNT_W'(pending_r));
  assert property (o_valid && !i_pop && !i_flush |=> o_valid && $stable(o_data));
`endif

endmodule
