module mbst_prpg_cover
  import mbst_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic i_start_valid,
  input test_common_t i_common,
  input logic i_abort,
  input logic o_done_valid,
  input logic i_done_ready,
  input slot_done_t o_done,
  input logic seed_active_r,
  input logic unload_r,
  input logic reload,
  input logic single_r,
  input capture_proc_t proc_nxt,
  input logic [1:0] seed_count_r,
  input logic seed_wait_r,
  input logic [2:0] state_r,
  input capture_proc_t proc_r,
  input logic held
);

  // sequencer states, as encoded in mbst_prpg_channel
  localparam logic [2:0] SEQ_SHIFT = 3'd1;
  localparam logic [2:0] SEQ_CAPTURE = 3'd2;

  logic seeded_r;
  logic reloaded_r;
  logic seeded_failed_r;

  // runs with seeds, and how the last one ended
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seeded_r <= 1'b0;
      reloaded_r <= 1'b0;
      seeded_failed_r <= 1'b0;
    end else begin
      if (reload) begin
        reloaded_r <= 1'b1;
      end
      if (o_done_valid && i_done_ready) begin
        seeded_failed_r <= seeded_r && o_done.status != DONE_PASS;
      end
      if (i_start_valid) begin
        seeded_r <= i_common.seed_count != '0;
        reloaded_r <= 1'b0;
        seeded_failed_r <= 1'b0;
      end
    end
  end

  // reloads
  cp_seed_reload :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    reload);
  cp_seed_reload_launch_shift :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    reload && single_r && proc_nxt.los);
  cp_seed_two_buffered :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    seed_count_r == 2'd2);

  // retry and abort of a seeded run
  cp_seed_retry :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_start_valid && i_common.seed_count != '0 && seeded_failed_r);
  cp_seed_abort :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    i_abort && reloaded_r && seed_active_r && !unload_r);

  // a late seed, possible only outside a legal configuration
  cp_seed_stall :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    seed_wait_r);

  // a dump holding a shift strobe, and the request of a launch-on-shift pattern
  cp_dump_hold_strobe :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    held && state_r == SEQ_SHIFT);
  cp_dump_hold_launch_shift :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    held && state_r == SEQ_CAPTURE && proc_r.los);

endmodule
