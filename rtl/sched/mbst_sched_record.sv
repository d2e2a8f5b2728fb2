module mbst_sched_record
  import mbst_pkg::*;
#(
    parameter bit REPAIR_EN = 1'b1,
    parameter bit OSC_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_online,

    // completion port
    input logic [NUM_SLOTS-1:0] i_done_valid,
    output logic [NUM_SLOTS-1:0] o_done_ready,
    input slot_done_t [NUM_SLOTS-1:0] i_done,
    input logic i_hold,

    // run state of the slots
    input logic [NUM_SLOTS-1:0][ENTRY_W-1:0] i_slot_entry,
    input logic [NUM_SLOTS-1:0] i_slot_run,
    input logic [NUM_SLOTS-1:0] i_slot_retry_enable,
    input logic [NUM_SLOTS-1:0] i_slot_stuck,
    input test_kind_e [NUM_SLOTS-1:0] i_slot_kind,
    input logic [NUM_SLOTS-1:0][PART_W-1:0] i_slot_target,
    input cause_e [NUM_SLOTS-1:0] i_slot_cause,

    // verdict on the accepted completion
    output logic o_busy,
    output logic [SLOT_W-1:0] o_slot,
    output logic o_retry,
    output cause_e o_retry_cause,
    output logic [DETAIL_W-1:0] o_retry_detail,
    output logic o_release,
    output logic o_timed_out,
    output test_kind_e o_timed_out_kind,
    output logic [PART_W-1:0] o_timed_out_target,

    // scan dumps
    input logic [NUM_PARTITIONS-1:0] i_dump_pending,
    input dump_result_t [NUM_PARTITIONS-1:0] i_dump_result,
    output logic o_arm_valid,
    output logic [PART_W-1:0] o_arm_partition,
    output logic [PATTERN_W-1:0] o_arm_interval,

    // records without a completion: skips and dropped retries
    input logic i_record_valid,
    input result_record_t i_record,

    // result queue
    output logic o_push_valid,
    output result_record_t o_push_record,
    output fault_vec_t o_fault_events
);

  localparam logic [NUM_SLOTS-1:0] SLOT_MASK = OSC_EN ? '1 : {1'b0, {(NUM_SLOTS - 1) {1'b1}}};

  // round robin
  logic [NUM_SLOTS-1:0] ready_r;
  logic [SLOT_W-1:0] last_r;
  logic [NUM_SLOTS-1:0] take;
  logic [NUM_SLOTS-1:0] dump_wait;
  logic [NUM_SLOTS-1:0] requests;
  logic [NUM_SLOTS-1:0] above_last;
  logic [NUM_SLOTS-1:0] masked;
  logic [NUM_SLOTS-1:0] grant;
  logic [SLOT_W-1:0] grant_slot;
  logic [SLOT_W-1:0] take_slot;
  slot_done_t take_done;

  // accepted completion
  logic comp_valid_r;
  logic [SLOT_W-1:0] comp_slot_r;
  slot_done_t comp_done_r;

  // verdict
  logic run;
  logic retry_wanted;
  logic retry;
  logic final_record;
  result_status_e status;
  cause_e cause;
  lbist_detail_t comp_first;
  lbist_detail_t comp_lbist;
  result_record_t comp_record;

  // dump arm
  logic arm;
  logic arm_valid_r;
  logic [PART_W-1:0] arm_partition_r;
  logic [PATTERN_W-1:0] arm_interval_r;

  // push
  logic push_valid_nxt;
  result_record_t push_record_nxt;
  fault_vec_t fault_nxt;
  logic push_valid_r;
  result_record_t push_record_r;
  fault_vec_t fault_r;

  // The ready mask is registered. A slot holds valid until ready, so a grant
  // made from last cycle's valid is still good, except for the slot that
  // transfers now, which is left out.
  // An LBIST completion waits for the end of its run's dump. The dump is
  // decided at the run's start, so the wait never begins under a grant.
  always_comb begin
    dump_wait = '0;
    dump_wait[SLOT_LBIST_BASE+:NUM_PARTITIONS] = i_dump_pending;
  end

  assign take = ready_r & i_done_valid;
  assign requests = i_done_valid & ~take & ~dump_wait & SLOT_MASK;

  always_comb begin
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      above_last[slot] = SLOT_W'(slot) > last_r;
    end
  end

  assign masked = requests & above_last;
  assign grant = (|masked) ? (masked & (~masked + NUM_SLOTS'(1))) :
      (requests & (~requests + NUM_SLOTS'(1)));

  always_comb begin
    grant_slot = '0;
    take_slot  = '0;
    take_done  = '0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      grant_slot = grant_slot | (grant[slot] ? SLOT_W'(slot) : '0);
      take_slot  = take_slot | (take[slot] ? SLOT_W'(slot) : '0);
      take_done  = take_done | (take[slot] ? i_done[slot] : '0);
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r      <= '0;
      last_r       <= SLOT_W'(NUM_SLOTS - 1);
      comp_valid_r <= 1'b0;
      comp_slot_r  <= '0;
    end else begin
      ready_r <= i_hold ? '0 : grant;
      if (!i_hold && |grant) begin
        last_r <= grant_slot;
      end
      comp_valid_r <= |take;
      if (|take) begin
        comp_slot_r <= take_slot;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (|take) begin
      comp_done_r <= take_done;
    end
  end

  // verdict on the completion
  assign run = i_slot_run[comp_slot_r];
  assign retry_wanted = !run && !i_slot_stuck[comp_slot_r] &&
      (i_slot_retry_enable[comp_slot_r] || (REPAIR_EN && comp_done_r.new_repair));

  always_comb begin
    retry  = 1'b0;
    status = STATUS_FAIL;
    cause  = comp_done_r.cause;
    case (comp_done_r.status)
      DONE_PASS: status = run ? STATUS_RETRIED : STATUS_PASS;
      DONE_FAIL: begin
        retry = retry_wanted && comp_done_r.cause != CAUSE_LOCK_LOSS &&
            comp_done_r.cause != CAUSE_CAPTURE_TIMEOUT;
      end
      DONE_SKIPPED: status = STATUS_SKIPPED;
      default: begin
        cause = i_slot_cause[comp_slot_r];
        case (i_slot_cause[comp_slot_r])
          CAUSE_WATCHDOG: begin
            retry  = retry_wanted;
            status = STATUS_TIMEOUT;
          end
          CAUSE_LOCK_TIMEOUT: status = STATUS_SKIPPED;
          default: status = STATUS_FAIL;
        endcase
      end
    endcase
  end

  assign final_record = comp_valid_r && !retry;

  // an LBIST record carries the dump outcome of its last run
  assign comp_first   = lbist_detail_t'(comp_done_r.detail);

  always_comb begin
    comp_lbist = comp_first;
    comp_lbist.dump = i_dump_result[i_slot_target[comp_slot_r]];
  end

  always_comb begin
    comp_record = '0;
    comp_record.entry = i_slot_entry[comp_slot_r];
    comp_record.kind = i_slot_kind[comp_slot_r];
    comp_record.target = i_slot_target[comp_slot_r];
    comp_record.status = status;
    comp_record.runs = run ? 2'd2 : 2'd1;
    comp_record = record_with_cause(comp_record, cause);
    comp_record.online = i_online;
    comp_record.detail = comp_done_r.detail;
    if (i_slot_kind[comp_slot_r] == KIND_LBIST) begin
      comp_record.detail = comp_lbist;
    end
  end

  // a first run failed on a mismatch and goes again, so its second run can dump
  assign arm = comp_valid_r && retry && i_slot_kind[comp_slot_r] == KIND_LBIST &&
      comp_done_r.status == DONE_FAIL && comp_done_r.cause == CAUSE_MISMATCH;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      arm_valid_r <= 1'b0;
    end else begin
      arm_valid_r <= arm;
    end
  end

  always_ff @(posedge i_clk) begin
    if (arm) begin
      arm_partition_r <= i_slot_target[comp_slot_r];
      arm_interval_r  <= comp_first.interval;
    end
  end

  // push register
  assign push_valid_nxt  = final_record || i_record_valid;
  assign push_record_nxt = final_record ? comp_record : i_record;

  always_comb begin
    fault_nxt = '0;
    if (push_valid_nxt) begin
      case (push_record_nxt.kind)
        KIND_LBIST: begin
          fault_nxt[FAULT_LBIST_FAIL]    = push_record_nxt.status == STATUS_FAIL;
          fault_nxt[FAULT_LBIST_TIMEOUT] = push_record_nxt.status == STATUS_TIMEOUT;
        end
        KIND_MBIST: begin
          fault_nxt[FAULT_MBIST_FAIL]    = push_record_nxt.status == STATUS_FAIL;
          fault_nxt[FAULT_MBIST_TIMEOUT] = push_record_nxt.status == STATUS_TIMEOUT;
        end
        default: begin
          fault_nxt[FAULT_OSC_FAIL]    = push_record_nxt.status == STATUS_FAIL;
          fault_nxt[FAULT_OSC_TIMEOUT] = push_record_nxt.status == STATUS_TIMEOUT;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_valid_r <= 1'b0;
      fault_r      <= '0;
    end else begin
      push_valid_r <= push_valid_nxt;
      fault_r      <= fault_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (push_valid_nxt) begin
      push_record_r <= push_record_nxt;
    end
  end

  assign o_done_ready = ready_r;
  assign o_busy = comp_valid_r;
  assign o_slot = comp_slot_r;
  assign o_retry = comp_valid_r && retry;
  assign o_retry_cause = status == STATUS_TIMEOUT ? CAUSE_WATCHDOG : comp_done_r.cause;
  assign o_retry_detail = comp_done_r.detail;
  assign o_release = final_record;
  assign o_timed_out = final_record && status == STATUS_TIMEOUT;
  assign o_timed_out_kind = i_slot_kind[comp_slot_r];
  assign o_timed_out_target = i_slot_target[comp_slot_r];
  assign o_push_valid = push_valid_r;
  assign o_push_record = push_record_r;
  assign o_fault_events = fault_r;
  assign o_arm_valid = arm_valid_r;
  assign o_arm_partition = arm_partition_r;
  assign o_arm_interval = arm_interval_r;

`ifndef SYNTHESIS
  // The simulator can show a clock edge at time zero, before the testbench
  // drives reset, so the checks wait for that first step to pass.
  logic checking;

  assign checking = i_rst_n && $time != 0;

  // completion handshake
  assert property (@(posedge i_clk) disable iff (!checking) $onehot0(ready_r));
  assert property (@(posedge i_clk) disable iff (!checking) (ready_r & ~i_done_valid) == '0);

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_hold
    assume property (@(posedge i_clk) disable iff (!checking)
        i_done_valid[slot] && !ready_r[slot] |=> i_done_valid[slot]);
    assume property (@(posedge i_clk) disable iff (!checking)
        i_done_valid[slot] && !ready_r[slot] |=> $stable(
        i_done[slot]
    ));
  end

  // no completion is taken during its dump
  assert property (@(posedge i_clk) disable iff (!checking) (take & dump_wait) == '0);
  assert property (@(posedge i_clk) disable iff (!checking) arm |-> !run);

  // one record source at a time
  assert property (@(posedge i_clk) disable iff (!checking) !(final_record && i_record_valid));
  assert property (@(posedge i_clk) disable iff (!checking) i_hold |-> ##2 !comp_valid_r);
`endif

endmodule
