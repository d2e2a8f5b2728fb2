module mbst_formal_result_queue_tb
  import mbst_pkg::*;
#(
    parameter bit CONTRACT_ENV = 1'b1,
    parameter int CYCLES = 400000
);

  logic           clk;
  logic           rst_n;
  logic           push_want;
  logic           push_valid;
  result_record_t push_record;
  logic           pop_want;
  logic           pop;
  result_record_t token;
  logic           pick_want;
  logic           token_pick;

  mbst_formal_result_queue #(
      .CONTRACT_ENV(CONTRACT_ENV)
  ) u_harness (
      .i_clk        (clk),
      .i_rst_n      (rst_n),
      .i_push_valid (push_valid),
      .i_push_record(push_record),
      .i_pop        (pop),
      .i_token      (token),
      .i_token_pick (token_pick)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  function automatic result_record_t random_record();
    return result_record_t'({$urandom(), $urandom(), $urandom(), $urandom()});
  endfunction

  // stimulus
  // Push and pop rates change every few hundred cycles, so the queue swings
  // between empty and full. Each reset starts a new token.
  logic counting;
  int   push_rate;
  int   pop_rate;
  int   tokens;
  int   full_cycles;
  int   both_cycles;

  initial begin
    counting = 1'b0;
    rst_n = 1'b0;
    push_want = 1'b0;
    push_record = '0;
    pop_want = 1'b0;
    token = random_record();
    pick_want = 1'b0;
    push_rate = 50;
    pop_rate = 50;
    repeat (4) @(posedge clk);
    rst_n    <= 1'b1;
    counting <= 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      if (cycle % 500 == 0) begin
        push_rate = $urandom_range(100);
        pop_rate  = $urandom_range(100);
      end
      rst_n <= $urandom_range(4999) != 0;
      if (!rst_n) begin
        token <= random_record();
      end
      push_want   <= $urandom_range(99) < push_rate;
      pop_want    <= $urandom_range(99) < pop_rate;
      pick_want   <= $urandom_range(19) == 0;
      push_record <= random_record();
      if ($urandom_range(19) == 0) begin
        push_record <= token;
      end
    end
    $display("result queue: %0d tokens out, %0d cycles full, %0d cycles with push and pop", tokens,
             full_cycles, both_cycles);
    if (tokens == 0 || full_cycles == 0 || both_cycles == 0) begin
      $fatal(1, "result queue: stimulus missed a case");
    end
    $finish;
  end

  // The contract environment never pushes into a full queue or pops an empty
  // one. The token is only picked on a push that carries it.
  assign push_valid = push_want && !(CONTRACT_ENV && u_harness.full);
  assign pop        = pop_want && !(CONTRACT_ENV && u_harness.empty);
  assign token_pick = pick_want && push_record == token;

  // case counts
  always_ff @(posedge clk) begin
    if (!counting) begin
      tokens      <= 0;
      full_cycles <= 0;
      both_cycles <= 0;
    end else if (rst_n) begin
      tokens      <= tokens + int'(u_harness.token_pop);
      full_cycles <= full_cycles + int'(u_harness.full);
      both_cycles <= both_cycles + int'(u_harness.push_taken && u_harness.pop_taken);
    end
  end

endmodule
