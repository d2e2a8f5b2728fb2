module mbst_march_xbar #(
    parameter int NUM_GROUPS = mbst_pkg::NUM_GROUPS,
    parameter int NUM_ENGINES = mbst_pkg::NUM_ENGINES,
    parameter int MEM_ADDR_WIDTH = mbst_pkg::MEM_ADDR_WIDTH,
    parameter int MEM_DATA_WIDTH = mbst_pkg::MEM_DATA_WIDTH,
    localparam int GROUP_INDEX_W = NUM_GROUPS > 1 ? $clog2(NUM_GROUPS) : 1,
    localparam int ENGINE_INDEX_W = NUM_ENGINES > 1 ? $clog2(NUM_ENGINES) : 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // engine side
    input logic [NUM_ENGINES-1:0] i_bound,
    input logic [GROUP_INDEX_W-1:0] i_group[NUM_ENGINES],
    input logic [NUM_ENGINES-1:0] i_en,
    input logic [NUM_ENGINES-1:0] i_we,
    input logic [NUM_ENGINES-1:0] i_rd,
    input logic [NUM_ENGINES-1:0] i_plane,
    input logic [NUM_ENGINES-1:0] i_search,
    input logic [mbst_pkg::MACRO_W-1:0] i_sel[NUM_ENGINES],
    input logic [MEM_ADDR_WIDTH-1:0] i_addr[NUM_ENGINES],
    input logic [MEM_ADDR_WIDTH-1:0] i_rd_addr[NUM_ENGINES],
    input logic [MEM_DATA_WIDTH-1:0] i_wdata[NUM_ENGINES],
    output logic [MEM_DATA_WIDTH-1:0] o_rdata[NUM_ENGINES],
    output logic [NUM_ENGINES-1:0] o_hit,
    output logic [NUM_ENGINES-1:0] o_multi_hit,
    output logic [MEM_ADDR_WIDTH-1:0] o_hit_index[NUM_ENGINES],

    // group side
    output logic [NUM_GROUPS-1:0] o_mem_test,
    output logic [NUM_GROUPS-1:0] o_mem_en,
    output logic [NUM_GROUPS-1:0] o_mem_we,
    output logic [NUM_GROUPS-1:0] o_mem_rd,
    output logic [NUM_GROUPS-1:0] o_mem_plane,
    output logic [NUM_GROUPS-1:0] o_mem_search,
    output logic [NUM_GROUPS-1:0][mbst_pkg::MACRO_W-1:0] o_mem_sel,
    output logic [NUM_GROUPS-1:0][MEM_ADDR_WIDTH-1:0] o_mem_addr,
    output logic [NUM_GROUPS-1:0][MEM_ADDR_WIDTH-1:0] o_mem_rd_addr,
    output logic [NUM_GROUPS-1:0][MEM_DATA_WIDTH-1:0] o_mem_wdata,
    input logic [NUM_GROUPS-1:0][MEM_DATA_WIDTH-1:0] i_mem_rdata,
    input logic [NUM_GROUPS-1:0] i_mem_hit,
    input logic [NUM_GROUPS-1:0] i_mem_multi_hit,
    input logic [NUM_GROUPS-1:0][MEM_ADDR_WIDTH-1:0] i_mem_hit_index
);

  import mbst_pkg::*;

  logic [NUM_GROUPS-1:0][NUM_ENGINES-1:0] owner;
  logic [NUM_GROUPS-1:0][ENGINE_INDEX_W-1:0] owner_index;
  logic [NUM_GROUPS-1:0] test_nxt;
  logic [NUM_GROUPS-1:0] en_nxt;
  logic [NUM_GROUPS-1:0] we_nxt;
  logic [NUM_GROUPS-1:0] rd_nxt;
  logic [NUM_GROUPS-1:0] plane_nxt;
  logic [NUM_GROUPS-1:0] search_nxt;
  logic [MACRO_W-1:0] sel_nxt[NUM_GROUPS];
  logic [MEM_ADDR_WIDTH-1:0] addr_nxt[NUM_GROUPS];
  logic [MEM_ADDR_WIDTH-1:0] rd_addr_nxt[NUM_GROUPS];
  logic [MEM_DATA_WIDTH-1:0] wdata_nxt[NUM_GROUPS];
  logic [NUM_GROUPS-1:0] test_r;
  logic [NUM_GROUPS-1:0] en_r;
  logic [NUM_GROUPS-1:0] we_r;
  logic [NUM_GROUPS-1:0] rd_r;
  logic [NUM_GROUPS-1:0] plane_r;
  logic [NUM_GROUPS-1:0] search_r;
  logic [NUM_GROUPS-1:0][MACRO_W-1:0] sel_r;
  logic [NUM_GROUPS-1:0][MEM_ADDR_WIDTH-1:0] addr_r;
  logic [NUM_GROUPS-1:0][MEM_ADDR_WIDTH-1:0] rd_addr_r;
  logic [NUM_GROUPS-1:0][MEM_DATA_WIDTH-1:0] wdata_r;
  logic [MEM_DATA_WIDTH-1:0] rdata_r[NUM_ENGINES];
  logic [NUM_ENGINES-1:0] hit_r;
  logic [NUM_ENGINES-1:0] multi_hit_r;
  logic [MEM_ADDR_WIDTH-1:0] hit_index_r[NUM_ENGINES];

  // binding
  always_comb begin
    for (int group = 0; group < NUM_GROUPS; group++) begin
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        owner[group][engine] = i_bound[engine] && (i_group[engine] == GROUP_INDEX_W'(group));
      end
    end
  end

  // engine to group, one owner per group
  always_comb begin
    for (int group = 0; group < NUM_GROUPS; group++) begin
      owner_index[group] = '0;
      for (int engine = NUM_ENGINES - 1; engine >= 0; engine--) begin
        if (owner[group][engine]) begin
          owner_index[group] = ENGINE_INDEX_W'(engine);
        end
      end
      test_nxt[group] = |owner[group];
      en_nxt[group] = test_nxt[group] && i_en[owner_index[group]];
      we_nxt[group] = test_nxt[group] && i_we[owner_index[group]];
      rd_nxt[group] = test_nxt[group] && i_rd[owner_index[group]];
      plane_nxt[group] = test_nxt[group] && i_plane[owner_index[group]];
      search_nxt[group] = test_nxt[group] && i_search[owner_index[group]];
      sel_nxt[group] = test_nxt[group] ? i_sel[owner_index[group]] : '0;
      addr_nxt[group] = test_nxt[group] ? i_addr[owner_index[group]] : '0;
      rd_addr_nxt[group] = test_nxt[group] ? i_rd_addr[owner_index[group]] : '0;
      wdata_nxt[group] = test_nxt[group] ? i_wdata[owner_index[group]] : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      test_r <= '0;
      en_r <= '0;
      we_r <= '0;
      rd_r <= '0;
      plane_r <= '0;
      search_r <= '0;
      sel_r <= '0;
      addr_r <= '0;
      rd_addr_r <= '0;
    end else begin
      test_r <= test_nxt;
      en_r <= en_nxt;
      we_r <= we_nxt;
      rd_r <= rd_nxt;
      plane_r <= plane_nxt;
      search_r <= search_nxt;
      for (int group = 0; group < NUM_GROUPS; group++) begin
        sel_r[group] <= sel_nxt[group];
        addr_r[group] <= addr_nxt[group];
        rd_addr_r[group] <= rd_addr_nxt[group];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    for (int group = 0; group < NUM_GROUPS; group++) begin
      wdata_r[group] <= wdata_nxt[group];
    end
  end

  assign o_mem_test = test_r;
  assign o_mem_en = en_r;
  assign o_mem_we = we_r;
  assign o_mem_rd = rd_r;
  assign o_mem_plane = plane_r;
  assign o_mem_search = search_r;
  assign o_mem_sel = sel_r;
  assign o_mem_addr = addr_r;
  assign o_mem_rd_addr = rd_addr_r;
  assign o_mem_wdata = wdata_r;

  // group to engine
  always_ff @(posedge i_clk) begin
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      rdata_r[engine] <= i_mem_rdata[i_group[engine]];
      hit_r[engine] <= i_mem_hit[i_group[engine]];
      multi_hit_r[engine] <= i_mem_multi_hit[i_group[engine]];
      hit_index_r[engine] <= i_mem_hit_index[i_group[engine]];
    end
  end

  assign o_rdata = rdata_r;
  assign o_hit = hit_r;
  assign o_multi_hit = multi_hit_r;
  assign o_hit_index = hit_index_r;

`ifndef SYNTHESIS
  // one engine per group
  for (genvar group = 0; group < NUM_GROUPS; group++) begin : g_binding_check
    a_exclusive :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(owner[group]))
    else $error("mbst_march_xbar: group %0d bound to more than one engine", group);
  end
`endif

endmodule
