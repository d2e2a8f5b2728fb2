// Read with read_verilog after both versions of the core half are flattened
// and renamed, so the structs of the package appear as flat vectors here.
// The answer is {status[2:0], data[31:0]}, and the reset flag stands for the
// reset status over it.
module mbst_eqy_jtag_bridge_miter (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic        i_dbg_en,
    input logic        i_request,
    input logic [44:0] i_request_payload,
    input logic        i_dbg_ready,
    input logic [32:0] i_dbg_response
);

  localparam logic [2:0] STATUS_DONE = 3'd1;
  localparam logic [2:0] STATUS_RESET = 3'd5;

  logic        gold_ack;
  logic [34:0] gold_answer;
  logic        gold_answer_reset;
  logic [ 2:0] gold_status;
  logic        gold_dbg_valid;
  logic [44:0] gold_dbg_request;
  logic        gate_ack;
  logic [34:0] gate_answer;
  logic        gate_answer_reset;
  logic [ 2:0] gate_status;
  logic        gate_dbg_valid;
  logic [44:0] gate_dbg_request;

  mbst_jtag_bridge_core_gold u_gold (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_dbg_en         (i_dbg_en),
      .i_request        (i_request),
      .i_request_payload(i_request_payload),
      .o_ack            (gold_ack),
      .o_answer         (gold_answer),
      .o_answer_reset   (gold_answer_reset),
      .o_dbg_valid      (gold_dbg_valid),
      .o_dbg_request    (gold_dbg_request),
      .i_dbg_ready      (i_dbg_ready),
      .i_dbg_response   (i_dbg_response)
  );

  mbst_jtag_bridge_core_gate u_gate (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_dbg_en         (i_dbg_en),
      .i_request        (i_request),
      .i_request_payload(i_request_payload),
      .o_ack            (gate_ack),
      .o_answer         (gate_answer),
      .o_answer_reset   (gate_answer_reset),
      .o_dbg_valid      (gate_dbg_valid),
      .o_dbg_request    (gate_dbg_request),
      .i_dbg_ready      (i_dbg_ready),
      .i_dbg_response   (i_dbg_response)
  );

  // relation of the two answers
  logic status_same;
  logic done_data_same;

  assign gold_status    = gold_answer_reset ? STATUS_RESET : gold_answer[34:32];
  assign gate_status    = gate_answer_reset ? STATUS_RESET : gate_answer[34:32];
  assign status_same    = gold_status == gate_status;
  assign done_data_same = gold_status != STATUS_DONE || gold_answer[31:0] == gate_answer[31:0];

  // The controls are reset in the first cycle, which may still load the
  // answer and the request payload from the unknown state before it. These
  // two have no reset, so from the second cycle on both versions hold the
  // same unknown contents in them, and the answers only as far as the
  // relation requires.
  reg initial_r = 1'b1;
  reg settled_r = 1'b0;

  always @(posedge i_clk) begin
    initial_r <= 1'b0;
    settled_r <= initial_r;
  end

  always @* begin
    if (initial_r) begin
      assume (!i_rst_n);
    end
    if (settled_r) begin
      assume (status_same && done_data_same);
      assume (gold_dbg_request == gate_dbg_request);
    end
  end

  // equal ports
  always @* begin
    if (!initial_r) begin
      assert (gold_ack == gate_ack);
      assert (gold_dbg_valid == gate_dbg_valid);
      assert (gold_dbg_request == gate_dbg_request);
      assert (status_same);
      assert (done_data_same);
    end
  end

  // both kinds of answer are reached
  always @* begin
    if (!initial_r) begin
      cover (gold_ack && gold_status != STATUS_DONE && gold_answer[31:0] != gate_answer[31:0]);
      cover (gold_ack && gold_status == STATUS_DONE && gold_answer[31:0] != '0);
    end
  end

endmodule
