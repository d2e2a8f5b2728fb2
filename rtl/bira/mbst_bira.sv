module mbst_bira #(
    parameter bit REPAIR_EN = 1'b1,
    parameter int NUM_GROUPS = mbst_pkg::NUM_GROUPS,
    parameter int GROUP_MACROS = mbst_pkg::GROUP_MACROS,
    parameter int NUM_ENGINES = mbst_pkg::NUM_ENGINES,
    parameter int MEM_ADDR_WIDTH = mbst_pkg::MEM_ADDR_WIDTH,
    parameter int MEM_DATA_WIDTH = mbst_pkg::MEM_DATA_WIDTH,
    parameter logic [mbst_pkg::MACRO_CLASS_W-1:0] MACRO_CLASS = mbst_pkg::MACRO_CLASS_DEFAULT
) (
    input logic i_clk,
    input logic i_rst_n,
    input mbst_pkg::config_t i_config,

    // test starts
    input logic [NUM_ENGINES-1:0] i_start_valid,
    input mbst_pkg::slot_start_t i_start,

    // fail stream from the march engines
    input logic [NUM_ENGINES-1:0] i_fail_valid,
    output logic [NUM_ENGINES-1:0] o_fail_ready,
    input mbst_pkg::fail_entry_t [NUM_ENGINES-1:0] i_fail,
    output logic [NUM_ENGINES-1:0] o_repair_valid,
    output mbst_pkg::repair_rsp_t [NUM_ENGINES-1:0] o_repair,

    // fuse load
    input logic i_fuse_valid,
    output logic o_fuse_ready,
    input logic [mbst_pkg::FUSE_W-1:0] i_fuse_data,
    input logic i_fuse_done,
    input logic i_boot_watchdog_expired,
    output logic o_fuse_load_done,
    output logic o_repair_ready,
    output logic [7:0] o_fuse_bad_count,

    // soft-repair chains
    output logic [NUM_GROUPS-1:0] o_rep_shift,
    output logic [NUM_GROUPS-1:0] o_rep_data,
    output logic [NUM_GROUPS-1:0] o_rep_update,

    // fuse program requests
    output logic o_fuse_prog_valid,
    input logic i_fuse_prog_ready,
    output logic [mbst_pkg::FUSE_W-1:0] o_fuse_prog_data,

    output mbst_pkg::fault_vec_t o_fault_events
);

  import mbst_pkg::*;

  // parameter checks
  if (2 * NUM_GROUPS * GROUP_MACROS > MACRO_CLASS_W) begin : g_class_width_check
    $error("mbst_bira: MACRO_CLASS has no class for every position");
  end

  for (genvar position = 0; position < NUM_GROUPS * GROUP_MACROS; position++) begin : g_class_check
    if (MACRO_CLASS[2*position+:2] == 2'd3) begin : g_reserved
      $error("mbst_bira: MACRO_CLASS names the reserved class 3");
    end
  end

  function automatic logic [NUM_GROUPS*GROUP_MACROS-1:0] sram_positions();
    logic [NUM_GROUPS*GROUP_MACROS-1:0] srams;
    for (int position = 0; position < NUM_GROUPS * GROUP_MACROS; position++) begin
      srams[position] = macro_class_e'(MACRO_CLASS[2*position+:2]) == MACRO_SRAM;
    end
    return srams;
  endfunction

  localparam logic [NUM_GROUPS*GROUP_MACROS-1:0] SRAMS = sram_positions();

  if (REPAIR_EN) begin : g_repair
    localparam int WORDS = NUM_GROUPS * GROUP_MACROS;
    localparam int WORD_INDEX_W = $clog2(WORDS);
    localparam int GROUP_INDEX_W = NUM_GROUPS > 1 ? $clog2(NUM_GROUPS) : 1;
    localparam int MACRO_INDEX_W = GROUP_MACROS > 1 ? $clog2(GROUP_MACROS) : 1;

    // repair RAM requesters: the fuse load, then the chains, the engines and
    // the program reader
    localparam int CHAIN_BASE = 1;
    localparam int ENGINE_BASE = CHAIN_BASE + NUM_GROUPS;
    localparam int PROGRAM_INDEX = ENGINE_BASE + NUM_ENGINES;
    localparam int REQUESTERS = PROGRAM_INDEX + 1;
    localparam int TAG_W = $clog2(REQUESTERS);

    // The RAM holds the repair and its CRC only. The macro field of a word is
    // its address and the reserved fields are zero, so both are rebuilt at the
    // port and still enter the CRC.
    typedef struct packed {
      logic [CRC_W-1:0] crc;
      repair_t repair;
    } stored_word_t;

    typedef enum logic [1:0] {
      BOOT_LOAD,
      BOOT_SHIFT,
      BOOT_WAIT,
      BOOT_READY
    } boot_state_e;

    // requests
    logic [REQUESTERS-1:0] request;
    logic [REQUESTERS-1:0] grant;
    logic [REQUESTERS-1:0] write;
    logic [WORD_INDEX_W-1:0] address[REQUESTERS];
    repair_t write_repair[REQUESTERS];
    logic [TAG_W-1:0] last_r;
    logic [TAG_W-1:0] winner;
    logic any_request;

    // RAM port
    logic command_valid_r;
    logic command_write_r;
    logic [WORD_INDEX_W-1:0] command_address_r;
    repair_t command_repair_r;
    logic [TAG_W-1:0] command_tag_r;
    logic [CRC_W-1:0] write_crc;
    fuse_word_t write_word;
    stored_word_t ram_wdata;
    stored_word_t ram_rdata;
    logic [WORD_INDEX_W-1:0] read_address_r;
    fuse_word_t read_word;
    logic [WORDS-1:0] word_valid_r;
    logic read_valid_r;
    logic read_stored_r;
    logic [TAG_W-1:0] read_tag_r;
    logic [CRC_W-1:0] read_crc;
    logic read_ok;
    logic result_valid_r;
    logic result_ok_r;
    logic [TAG_W-1:0] result_tag_r;
    fuse_word_t result_data_r;
    repair_t result_repair;
    logic parity_fault_r;

    // fuse and boot shift
    logic fuse_load_req;
    logic fuse_load_write;
    logic [WORD_INDEX_W-1:0] fuse_load_addr;
    repair_t fuse_load_repair;
    logic fuse_load_done;
    logic fuse_crc_fault;
    boot_state_e boot_state_r;
    logic repair_ready_r;

    // chains
    logic [NUM_GROUPS-1:0] chain_start;
    logic [NUM_GROUPS-1:0] chain_busy;
    logic [NUM_GROUPS-1:0] chain_done;
    logic [NUM_GROUPS-1:0] chain_req;
    logic [MACRO_INDEX_W-1:0] chain_macro[NUM_GROUPS];

    // engines
    logic [GROUP_INDEX_W-1:0] engine_group[NUM_ENGINES];
    logic [NUM_ENGINES-1:0] engine_req;
    logic [NUM_ENGINES-1:0] engine_write;
    logic [MACRO_INDEX_W-1:0] engine_macro[NUM_ENGINES];
    repair_t engine_wdata[NUM_ENGINES];
    logic [NUM_ENGINES-1:0] engine_chain_start;
    logic [NUM_ENGINES-1:0] engine_release;
    logic [GROUP_MACROS-1:0] engine_release_macros[NUM_ENGINES];
    logic [NUM_ENGINES-1:0] engine_commit;
    logic [MACRO_INDEX_W-1:0] engine_commit_macro[NUM_ENGINES];

    // program reader
    logic [WORDS-1:0] program_set;
    logic [NUM_ENGINES-1:0][WORD_INDEX_W-1:0] commit_word;
    logic program_req;
    logic [WORD_INDEX_W-1:0] program_addr;

    // requests
    always_comb begin
      request = '0;
      write   = '0;
      for (int index = 0; index < REQUESTERS; index++) begin
        address[index] = '0;
        write_repair[index] = '0;
      end
      request[0] = fuse_load_req;
      write[0] = fuse_load_write;
      address[0] = fuse_load_addr;
      write_repair[0] = fuse_load_repair;
      for (int group = 0; group < NUM_GROUPS; group++) begin
        request[CHAIN_BASE+group] = chain_req[group];
        address[CHAIN_BASE+group] = WORD_INDEX_W'(group * GROUP_MACROS)
            + WORD_INDEX_W'(chain_macro[group]);
      end
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        request[ENGINE_BASE+engine] = engine_req[engine];
        write[ENGINE_BASE+engine] = engine_write[engine];
        address[ENGINE_BASE+engine] = WORD_INDEX_W'(int'(engine_group[engine]) * GROUP_MACROS)
            + WORD_INDEX_W'(engine_macro[engine]);
        write_repair[ENGINE_BASE+engine] = engine_wdata[engine];
      end
      request[PROGRAM_INDEX] = program_req;
      address[PROGRAM_INDEX] = program_addr;
    end

    // Round robin among the test-time requesters; the fuse load comes
    // first because it runs alone at boot and must never wait.
    always_comb begin
      logic found;
      found  = 1'b0;
      winner = '0;
      if (request[0]) begin
        winner = '0;
        found  = 1'b1;
      end
      for (int index = 1; index < REQUESTERS; index++) begin
        if (!found && request[index] && TAG_W'(index) > last_r) begin
          winner = TAG_W'(index);
          found  = 1'b1;
        end
      end
      for (int index = 1; index < REQUESTERS; index++) begin
        if (!found && request[index]) begin
          winner = TAG_W'(index);
          found  = 1'b1;
        end
      end
      any_request = found;
      grant = '0;
      if (found) begin
        grant[winner] = 1'b1;
      end
    end

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        last_r <= '0;
        command_valid_r <= 1'b0;
        command_write_r <= 1'b0;
        command_tag_r <= '0;
      end else begin
        command_valid_r <= any_request;
        command_write_r <= any_request && write[winner];
        command_tag_r   <= winner;
        if (any_request && winner != '0) begin
          last_r <= winner;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      command_address_r <= address[winner];
      command_repair_r  <= write_repair[winner];
    end

    // repair RAM, CRC added on every write and checked on every read
    always_comb begin
      write_word = '0;
      write_word.macro = MACRO_ID_W'(command_address_r);
      write_word.repair = command_repair_r;
    end

    mbst_bira_crc #(
        .BYTES(FUSE_PAYLOAD_W / 8)
    ) u_write_crc (
        .i_data(write_word[FUSE_PAYLOAD_W-1:0]),
        .o_crc (write_crc)
    );

    assign ram_wdata = '{crc: write_crc, repair: command_repair_r};

    mbst_ram_1p #(
        .WIDTH($bits(stored_word_t)),
        .DEPTH(WORDS)
    ) u_repair_ram (
        .i_clk(i_clk),
        .i_en(command_valid_r),
        .i_we(command_write_r),
        .i_addr(command_address_r),
        .i_wdata(ram_wdata),
        .o_rdata(ram_rdata)
    );

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        word_valid_r <= '0;
        read_valid_r <= 1'b0;
        read_stored_r <= 1'b0;
        read_tag_r <= '0;
      end else begin
        if (command_valid_r && command_write_r) begin
          word_valid_r[command_address_r] <= 1'b1;
        end
        read_valid_r <= command_valid_r && !command_write_r;
        read_stored_r <= word_valid_r[command_address_r];
        read_tag_r <= command_tag_r;
      end
    end

    always_ff @(posedge i_clk) begin
      read_address_r <= command_address_r;
    end

    always_comb begin
      read_word = '0;
      read_word.crc = ram_rdata.crc;
      read_word.macro = MACRO_ID_W'(read_address_r);
      read_word.repair = ram_rdata.repair;
    end

    mbst_bira_crc #(
        .BYTES(FUSE_PAYLOAD_W / 8)
    ) u_read_crc (
        .i_data(read_word[FUSE_PAYLOAD_W-1:0]),
        .o_crc (read_crc)
    );

    // A macro without a stored word reads as no repair.
    assign read_ok = read_stored_r && read_crc == read_word.crc;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        result_valid_r <= 1'b0;
        result_ok_r <= 1'b0;
        result_tag_r <= '0;
        parity_fault_r <= 1'b0;
      end else begin
        result_valid_r <= read_valid_r;
        result_ok_r <= read_ok;
        result_tag_r <= read_tag_r;
        parity_fault_r <= read_valid_r && read_stored_r && !read_ok;
      end
    end

    always_ff @(posedge i_clk) begin
      result_data_r <= read_ok ? read_word : '0;
    end

    assign result_repair = result_data_r.repair;

    // fuse load and program requests
    mbst_bira_fuse #(
        .NUM_GROUPS(NUM_GROUPS),
        .GROUP_MACROS(GROUP_MACROS),
        .NUM_ENGINES(NUM_ENGINES),
        .MEM_ADDR_WIDTH(MEM_ADDR_WIDTH),
        .MEM_DATA_WIDTH(MEM_DATA_WIDTH),
        .MACRO_CLASS(MACRO_CLASS)
    ) u_fuse (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_fuse_valid(i_fuse_valid),
        .o_fuse_ready(o_fuse_ready),
        .i_fuse_data(i_fuse_data),
        .i_fuse_done(i_fuse_done),
        .i_boot_watchdog_expired(i_boot_watchdog_expired),
        .o_load_done(fuse_load_done),
        .o_bad_count(o_fuse_bad_count),
        .o_crc_fault(fuse_crc_fault),
        .o_load_req(fuse_load_req),
        .o_load_write(fuse_load_write),
        .o_load_addr(fuse_load_addr),
        .o_load_repair(fuse_load_repair),
        .i_load_grant(grant[0]),
        .i_load_valid(result_valid_r && result_tag_r == '0),
        .i_program_set(program_set),
        .i_commit(engine_commit),
        .i_commit_word(commit_word),
        .o_read_req(program_req),
        .o_read_addr(program_addr),
        .i_read_grant(grant[PROGRAM_INDEX]),
        .i_read_valid(result_valid_r && result_tag_r == TAG_W'(PROGRAM_INDEX)),
        .i_read_ok(result_ok_r),
        .i_read_data(result_data_r),
        .o_fuse_prog_valid(o_fuse_prog_valid),
        .i_fuse_prog_ready(i_fuse_prog_ready),
        .o_fuse_prog_data(o_fuse_prog_data)
    );

    // boot shift of every chain after the fuse load
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        boot_state_r   <= BOOT_LOAD;
        repair_ready_r <= 1'b0;
      end else begin
        case (boot_state_r)
          BOOT_LOAD: begin
            if (fuse_load_done) begin
              boot_state_r <= BOOT_SHIFT;
            end
          end
          BOOT_SHIFT: begin
            boot_state_r <= BOOT_WAIT;
          end
          BOOT_WAIT: begin
            if (chain_busy == '0) begin
              boot_state_r   <= BOOT_READY;
              repair_ready_r <= 1'b1;
            end
          end
          default: boot_state_r <= BOOT_READY;
        endcase
      end
    end

    assign o_fuse_load_done = fuse_load_done;
    assign o_repair_ready   = repair_ready_r;

    // chains
    always_comb begin
      chain_start = {NUM_GROUPS{boot_state_r == BOOT_SHIFT}};
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        if (engine_chain_start[engine]) begin
          chain_start = chain_start | (NUM_GROUPS'(1) << engine_group[engine]);
        end
      end
    end

    for (genvar group = 0; group < NUM_GROUPS; group++) begin : g_chain
      mbst_bira_chain #(
          .GROUP_MACROS(GROUP_MACROS),
          .SRAM_MACROS (SRAMS[group*GROUP_MACROS+:GROUP_MACROS])
      ) u_chain (
          .i_clk(i_clk),
          .i_rst_n(i_rst_n),
          .i_start(chain_start[group]),
          .o_busy(chain_busy[group]),
          .o_done(chain_done[group]),
          .o_read_req(chain_req[group]),
          .o_read_macro(chain_macro[group]),
          .i_read_grant(grant[CHAIN_BASE+group]),
          .i_read_valid(result_valid_r && result_tag_r == TAG_W'(CHAIN_BASE + group)),
          .i_read_data(result_repair),
          .o_rep_shift(o_rep_shift[group]),
          .o_rep_data(o_rep_data[group]),
          .o_rep_update(o_rep_update[group])
      );
    end

    // engines
    for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine
      mbst_bira_engine #(
          .NUM_GROUPS  (NUM_GROUPS),
          .GROUP_MACROS(GROUP_MACROS),
          .MACRO_CLASS (MACRO_CLASS)
      ) u_engine (
          .i_clk(i_clk),
          .i_rst_n(i_rst_n),
          .i_fuse_program_enable(i_config.fuse_program_enable),
          .i_start_valid(i_start_valid[engine]),
          .i_start(i_start),
          .i_fail_valid(i_fail_valid[engine]),
          .o_fail_ready(o_fail_ready[engine]),
          .i_fail(i_fail[engine]),
          .o_repair_valid(o_repair_valid[engine]),
          .o_repair(o_repair[engine]),
          .o_group(engine_group[engine]),
          .o_mem_req(engine_req[engine]),
          .o_mem_write(engine_write[engine]),
          .o_mem_macro(engine_macro[engine]),
          .o_mem_wdata(engine_wdata[engine]),
          .i_mem_grant(grant[ENGINE_BASE+engine]),
          .i_mem_valid(result_valid_r && result_tag_r == TAG_W'(ENGINE_BASE + engine)),
          .i_mem_rdata(result_repair),
          .o_chain_start(engine_chain_start[engine]),
          .i_chain_done(chain_done[engine_group[engine]]),
          .o_program_release(engine_release[engine]),
          .o_program_macros(engine_release_macros[engine]),
          .o_commit(engine_commit[engine]),
          .o_commit_macro(engine_commit_macro[engine])
      );
    end

    // program bookkeeping by group
    always_comb begin
      program_set = '0;
      for (int group = 0; group < NUM_GROUPS; group++) begin
        for (int engine = 0; engine < NUM_ENGINES; engine++) begin
          if (engine_release[engine] && int'(engine_group[engine]) == group) begin
            program_set[group*GROUP_MACROS+:GROUP_MACROS] |= engine_release_macros[engine];
          end
        end
      end
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        commit_word[engine] = WORD_INDEX_W'(int'(engine_group[engine]) * GROUP_MACROS)
            + WORD_INDEX_W'(engine_commit_macro[engine]);
      end
    end

    // fault events
    always_comb begin
      o_fault_events = '0;
      o_fault_events[FAULT_FUSE_CRC] = fuse_crc_fault;
      o_fault_events[FAULT_PARITY] = parity_fault_r;
    end

    // configuration and word fields the repair does not use
    logic unused_fields;
    assign unused_fields = ^{
      i_config,
      write_word.crc,
      result_data_r.crc,
      result_data_r.reserved_high,
      result_data_r.macro,
      result_data_r.reserved_low
    };

`ifndef SYNTHESIS
    a_grant_onehot :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(grant))
    else $error("mbst_bira: more than one repair RAM grant");

    // the repair RAM holds words of SRAM positions only
    a_write_sram :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      command_valid_r && command_write_r |-> SRAMS[command_address_r])
    else $error("mbst_bira: repair RAM word written for a position that is not an SRAM");

    a_chain_start_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) (chain_start & chain_busy) == '0)
    else $error("mbst_bira: chain started while shifting");
`endif

  end else begin : g_bypass
    // The repair logic is not built: every end entry is answered at once and
    // the fuse, chain and program ports stay idle.
    logic [NUM_ENGINES-1:0] ready_r;
    logic [NUM_ENGINES-1:0] had_fail_r;
    logic [NUM_ENGINES-1:0] response_valid_r;
    repair_rsp_t [NUM_ENGINES-1:0] response_r;
    logic done_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ready_r <= '0;
        had_fail_r <= '0;
        response_valid_r <= '0;
        response_r <= '0;
        done_r <= 1'b0;
      end else begin
        ready_r <= '1;
        done_r  <= 1'b1;
        for (int engine = 0; engine < NUM_ENGINES; engine++) begin
          response_valid_r[engine] <= 1'b0;
          if (ready_r[engine] && i_fail_valid[engine]) begin
            if (i_fail[engine].kind == FAIL_WORD) begin
              had_fail_r[engine] <= 1'b1;
            end else begin
              response_valid_r[engine] <= 1'b1;
              response_r[engine] <= '0;
              if (i_fail[engine].kind == FAIL_MACRO_END) begin
                response_r[engine].outcome <= had_fail_r[engine] ? REPAIR_DISABLED : REPAIR_NONE;
                had_fail_r[engine] <= 1'b0;
              end else begin
                response_r[engine].outcome <=
                    (i_fail[engine].run_failed || i_fail[engine].uncovered) ? REPAIR_DISABLED
                    : REPAIR_NONE;
                had_fail_r[engine] <= 1'b0;
              end
            end
          end
        end
      end
    end

    assign o_fail_ready = ready_r;
    assign o_repair_valid = response_valid_r;
    assign o_repair = response_r;
    assign o_fuse_ready = 1'b0;
    assign o_fuse_load_done = done_r;
    assign o_repair_ready = done_r;
    assign o_fuse_bad_count = '0;
    assign o_rep_shift = '0;
    assign o_rep_data = '0;
    assign o_rep_update = '0;
    assign o_fuse_prog_valid = 1'b0;
    assign o_fuse_prog_data = '0;
    assign o_fault_events = '0;

    logic unused_inputs;
    assign unused_inputs = ^{
      i_config,
      i_start_valid,
      i_start,
      i_fuse_valid,
      i_fuse_data,
      i_fuse_done,
      i_boot_watchdog_expired,
      i_fuse_prog_ready
    };
  end

endmodule
