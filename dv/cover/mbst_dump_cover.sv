module mbst_dump_cover
  import mbst_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic push_valid,
  input result_record_t push_record,
  input dump_config_t dump_config,
  input logic dump_ptr_reset,
  input logic [AXI_ADDR_W-1:0] dump_ptr,
  input logic dump_end_request,
  input logic dump_end_clear,
  input logic [NUM_PARTITIONS-1:0] start_valid,
  input logic [NUM_PARTITIONS-1:0] due,
  input logic take,
  input logic full,
  input logic clipped,
  input logic [3:0] phase,
  input logic [PART_W-1:0] part,
  input logic run_stop,
  input logic capture_finishes,
  input logic hold_expiry,
  input logic wait_expiry,
  input logic response,
  input logic response_error,
  input logic [$clog2(DUMP_MAX_OUTSTANDING + 1)-1:0] outstanding,
  input logic [DUMP_TIMEOUT_W-1:0] end_count
);

  // phases of the dump unit, as encoded in mbst_dump
  localparam logic [3:0] PHASE_COUNT = 4'd2;
  localparam logic [3:0] PHASE_RESERVE = 4'd4;
  localparam logic [3:0] PHASE_OPEN = 4'd5;
  localparam logic [3:0] PHASE_DATA = 4'd6;
  localparam logic [3:0] PHASE_FINAL = 4'd7;

  lbist_detail_t detail;
  logic lbist_record;
  logic [NUM_PARTITIONS-1:0] zero_size_r;
  logic [NUM_PARTITIONS-1:0] run_stop_r;
  logic [NUM_PARTITIONS-1:0] hold_expiry_r;
  logic [NUM_PARTITIONS-1:0] wait_expiry_r;
  logic end_waited_r;

  assign detail = lbist_detail_t'(push_record.detail);
  assign lbist_record = push_valid && push_record.kind == KIND_LBIST;

  // why the dump of each partition's last run ended, kept until its next start
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      zero_size_r <= '0;
      run_stop_r <= '0;
      hold_expiry_r <= '0;
      wait_expiry_r <= '0;
      end_waited_r <= 1'b0;
    end else begin
      for (int p = 0; p < NUM_PARTITIONS; p++) begin
        if (start_valid[p]) begin
          zero_size_r[p] <= due[p] && dump_config.size == '0;
          run_stop_r[p] <= 1'b0;
          hold_expiry_r[p] <= 1'b0;
          wait_expiry_r[p] <= 1'b0;
        end
      end
      if (run_stop && !capture_finishes) begin
        run_stop_r[part] <= 1'b1;
      end
      if (hold_expiry) begin
        hold_expiry_r[part] <= 1'b1;
      end
      if (wait_expiry) begin
        wait_expiry_r[part] <= 1'b1;
      end
      end_waited_r <= dump_end_request && !dump_end_clear;
    end
  end

  // dump status in the record of the dumping run
  cp_dump_record_none :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    lbist_record && detail.dump.status == DUMP_NONE && zero_size_r[push_record.target]);
  cp_dump_record_complete :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    lbist_record && detail.dump.status == DUMP_COMPLETE);
  cp_dump_record_truncated :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    lbist_record && detail.dump.status == DUMP_TRUNCATED);
  cp_dump_record_busy :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    lbist_record && detail.dump.status == DUMP_BUSY);
  cp_dump_record_bus_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    lbist_record && detail.dump.status == DUMP_BUS_ERROR);
  cp_dump_record_incomplete_run_stop :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    lbist_record && detail.dump.status == DUMP_INCOMPLETE && run_stop_r[push_record.target]);
  cp_dump_record_incomplete_hold :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    lbist_record && detail.dump.status == DUMP_INCOMPLETE && hold_expiry_r[push_record.target]);
  cp_dump_record_incomplete_slave_wait :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    lbist_record && detail.dump.status == DUMP_INCOMPLETE && wait_expiry_r[push_record.target]);
  cp_dump_record_hung :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    lbist_record && detail.dump.status == DUMP_HUNG);

  // buffer and region
  cp_dump_full_buffer :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    take && full);
  cp_dump_limit_zero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    phase == PHASE_COUNT && dump_config.limit == '0);
  cp_dump_region_clipped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    phase == PHASE_RESERVE && clipped);
  cp_dump_pointer_reset :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    dump_ptr_reset && dump_ptr != '0);

  // session end waiting on bursts in flight
  cp_dump_end_wait_clear :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    dump_end_request && end_waited_r && outstanding == '0);
  cp_dump_end_wait_expiry :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    dump_end_request && outstanding != '0 && end_count >= dump_config.timeout);

  // error responses, by the burst they answer
  cp_dump_error_open_header :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    response_error && phase == PHASE_OPEN);
  cp_dump_error_data_burst :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    response_error && phase == PHASE_DATA);
  cp_dump_error_final_header :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    response && response_error && phase == PHASE_FINAL);

endmodule
