// Resolver hash probe and name compare
module gx_sym_lookup (
    clk,
    rst_n,
    gx_sym_dq_valid,
    gx_sym_dq_pop,
    gx_sym_dq_isname,
    gx_sym_dq_event,
    gx_sym_dq_off,
    gx_sym_dq_status,
    gx_sym_dq_code,
    gx_sym_dq_isval,
    gx_sym_dq_refmask,
    gx_sym_dq_nbytes,
    gx_sym_dq_word,
    gx_sym_dq_len,
    gx_sym_dq_crc,
    gx_sym_dq_start,
    gx_sym_dq_chk,
    gx_sym_dq_match,
    gx_sym_ring_we,
    gx_sym_ring_waddr,
    gx_sym_ring_wdata,
    gx_sym_ring_freed,
    gx_sym_tbl_go,
    gx_sym_tbl_own,
    gx_csr_tbl_we,
    gx_csr_tbl_sel,
    gx_csr_tbl_addr,
    gx_csr_tbl_wdata,
    gx_sym_tbl_word,
    gx_sym_front_req,
    gx_sym_front_addr,
    gx_sym_front_grant,
    gx_sym_store_rdata,
    gx_sym_res_valid,
    gx_sym_res_pop,
    gx_sym_res_event,
    gx_sym_res_off,
    gx_sym_res_status,
    gx_sym_res_code,
    gx_sym_res_isval,
    gx_sym_res_refmask,
    gx_sym_res_nbytes,
    gx_sym_res_data,
    gx_sym_res_sym,
    gx_sym_res_len,
    gx_sym_res_crc,
    gx_sym_res_head,
    gx_sym_res_ptr,
    gx_sym_res_amb,
    gx_sym_res_chk,
    gx_sym_res_match,
    gx_sym_lookup_idle
);

  `include "gx_params.vh"

  localparam GX_SYM_RING_AW = 6;
  localparam GX_SYM_RING_WORDS = 1 << GX_SYM_RING_AW;
  localparam GX_SYM_LEN_W = 8;
  localparam GX_SYM_TBL_AW = (GX_NSTORE_W > GX_NHBKT_W) ? GX_NSTORE_W : GX_NHBKT_W;
  localparam GX_SYM_TBL_DW = (GX_NBUCKET_W > 64) ? GX_NBUCKET_W : 64;
  localparam GX_SYM_NW_W = 6;
  localparam GX_SYM_CANDS = 8;
  localparam GX_SYM_CAND_W = GX_NSYM_W + GX_NSTORE_W;

  // Token fields carried through every stage
  localparam GX_SYM_IT_START = 0;
  localparam GX_SYM_IT_CRC = GX_SYM_IT_START + GX_SYM_RING_AW;
  localparam GX_SYM_IT_LEN = GX_SYM_IT_CRC + 32;
  localparam GX_SYM_IT_WORD = GX_SYM_IT_LEN + GX_SYM_LEN_W;
  localparam GX_SYM_IT_NBYTES = GX_SYM_IT_WORD + 64;
  localparam GX_SYM_IT_REFMASK = GX_SYM_IT_NBYTES + 3;
  localparam GX_SYM_IT_ISVAL = GX_SYM_IT_REFMASK + GX_W;
  localparam GX_SYM_IT_CODE = GX_SYM_IT_ISVAL + 1;
  localparam GX_SYM_IT_STATUS = GX_SYM_IT_CODE + 4;
  localparam GX_SYM_IT_OFF = GX_SYM_IT_STATUS + 2;
  localparam GX_SYM_IT_EVENT = GX_SYM_IT_OFF + GX_OFF_W;
  localparam GX_SYM_IT_ISNAME = GX_SYM_IT_EVENT + 4;
  localparam GX_SYM_IT_CHK = GX_SYM_IT_ISNAME + 1;
  localparam GX_SYM_IT_MATCH = GX_SYM_IT_CHK + 1;
  localparam GX_SYM_IT_W = GX_SYM_IT_MATCH + 1;

  // Compare queue entry: item, word count, candidate mask and candidates
  localparam GX_SYM_CQ_NW = GX_SYM_IT_W;
  localparam GX_SYM_CQ_MASK = GX_SYM_CQ_NW + GX_SYM_NW_W;
  localparam GX_SYM_CQ_CANDS = GX_SYM_CQ_MASK + GX_SYM_CANDS;
  localparam GX_SYM_CQ_W = GX_SYM_CQ_CANDS + GX_SYM_CANDS * GX_SYM_CAND_W;
  localparam GX_SYM_CQ_DEPTH = 4;

  // Resolved queue entry
  localparam GX_SYM_RQ_CRC = 0;
  localparam GX_SYM_RQ_LEN = GX_SYM_RQ_CRC + 32;
  localparam GX_SYM_RQ_SYM = GX_SYM_RQ_LEN + GX_SYM_LEN_W;
  localparam GX_SYM_RQ_DATA = GX_SYM_RQ_SYM + GX_SYM_W;
  localparam GX_SYM_RQ_NBYTES = GX_SYM_RQ_DATA + 8 * GX_W;
  localparam GX_SYM_RQ_REFMASK = GX_SYM_RQ_NBYTES + 3;
  localparam GX_SYM_RQ_ISVAL = GX_SYM_RQ_REFMASK + GX_W;
  localparam GX_SYM_RQ_CODE = GX_SYM_RQ_ISVAL + 1;
  localparam GX_SYM_RQ_STATUS = GX_SYM_RQ_CODE + 4;
  localparam GX_SYM_RQ_OFF = GX_SYM_RQ_STATUS + 2;
  localparam GX_SYM_RQ_EVENT = GX_SYM_RQ_OFF + GX_OFF_W;
  localparam GX_SYM_RQ_HEAD = GX_SYM_RQ_EVENT + 4;
  localparam GX_SYM_RQ_PTR = GX_SYM_RQ_HEAD + 64;
  localparam GX_SYM_RQ_AMB = GX_SYM_RQ_PTR + GX_NSTORE_W;
  localparam GX_SYM_RQ_CHK = GX_SYM_RQ_AMB + 1;
  localparam GX_SYM_RQ_MATCH = GX_SYM_RQ_CHK + 1;
  localparam GX_SYM_RQ_W = GX_SYM_RQ_MATCH + 1;
  localparam GX_SYM_RQ_DEPTH = 4;

  input wire clk;
  input wire rst_n;
  input wire gx_sym_dq_valid;
  output wire gx_sym_dq_pop;
  input wire gx_sym_dq_isname;
  input wire [3:0] gx_sym_dq_event;
  input wire [GX_OFF_W-1:0] gx_sym_dq_off;
  input wire [1:0] gx_sym_dq_status;
  input wire [3:0] gx_sym_dq_code;
  input wire gx_sym_dq_isval;
  input wire [GX_W-1:0] gx_sym_dq_refmask;
  input wire [2:0] gx_sym_dq_nbytes;
  input wire [63:0] gx_sym_dq_word;
  input wire [GX_SYM_LEN_W-1:0] gx_sym_dq_len;
  input wire [31:0] gx_sym_dq_crc;
  input wire [GX_SYM_RING_AW-1:0] gx_sym_dq_start;
  input wire gx_sym_dq_chk;
  input wire gx_sym_dq_match;
  input wire gx_sym_ring_we;
  input wire [GX_SYM_RING_AW-1:0] gx_sym_ring_waddr;
  input wire [63:0] gx_sym_ring_wdata;
  output wire [GX_SYM_RING_AW:0] gx_sym_ring_freed;
  input wire gx_sym_tbl_go;
  input wire gx_sym_tbl_own;
  input wire gx_csr_tbl_we;
  input wire [3:0] gx_csr_tbl_sel;
  input wire [GX_SYM_TBL_AW-1:0] gx_csr_tbl_addr;
  input wire [GX_SYM_TBL_DW-1:0] gx_csr_tbl_wdata;
  output reg [GX_TBL_DATA_W-1:0] gx_sym_tbl_word;
  input wire gx_sym_front_req;
  input wire [GX_NSTORE_W-1:0] gx_sym_front_addr;
  output wire gx_sym_front_grant;
  output wire [63:0] gx_sym_store_rdata;
  output wire gx_sym_res_valid;
  input wire gx_sym_res_pop;
  output wire [3:0] gx_sym_res_event;
  output wire [GX_OFF_W-1:0] gx_sym_res_off;
  output wire [1:0] gx_sym_res_status;
  output wire [3:0] gx_sym_res_code;
  output wire gx_sym_res_isval;
  output wire [GX_W-1:0] gx_sym_res_refmask;
  output wire [2:0] gx_sym_res_nbytes;
  output wire [8*GX_W-1:0] gx_sym_res_data;
  output wire [GX_SYM_W-1:0] gx_sym_res_sym;
  output wire [GX_SYM_LEN_W-1:0] gx_sym_res_len;
  output wire [31:0] gx_sym_res_crc;
  output wire [63:0] gx_sym_res_head;
  output wire [GX_NSTORE_W-1:0] gx_sym_res_ptr;
  output wire gx_sym_res_amb;
  output wire gx_sym_res_chk;
  output wire gx_sym_res_match;
  output wire gx_sym_lookup_idle;

  // Probe stages
  reg gx_sym_probe_valid_s1;
  reg gx_sym_probe_valid_s2;
  reg [GX_SYM_IT_W-1:0] gx_sym_probe_item_s1;
  reg [GX_SYM_IT_W-1:0] gx_sym_probe_item_s2;

  // Walker state
  reg [GX_SYM_CANDS-1:0] gx_sym_walk_done_q;
  reg [GX_SYM_NW_W-2:0] gx_sym_walk_word_q;
  reg gx_sym_walk_first_q;

  // Compare stages
  reg gx_sym_cmp_valid_s3;
  reg gx_sym_cmp_read_s3;
  reg gx_sym_cmp_first_s3;
  reg gx_sym_cmp_last_s3;
  reg gx_sym_cmp_end_s3;
  reg [GX_NSYM_W-1:0] gx_sym_cmp_sym_s3;
  reg [GX_NSTORE_W-1:0] gx_sym_cmp_ptr_s3;
  reg gx_sym_cmp_amb_s3;
  reg gx_sym_cmp_head_s3;
  reg [GX_SYM_IT_W-1:0] gx_sym_cmp_item_s3;
  reg gx_sym_cmp_valid_s4;
  reg gx_sym_cmp_read_s4;
  reg gx_sym_cmp_first_s4;
  reg gx_sym_cmp_last_s4;
  reg gx_sym_cmp_end_s4;
  reg [GX_NSYM_W-1:0] gx_sym_cmp_sym_s4;
  reg [GX_NSTORE_W-1:0] gx_sym_cmp_ptr_s4;
  reg gx_sym_cmp_amb_s4;
  reg gx_sym_cmp_head_s4;
  reg [GX_SYM_IT_W-1:0] gx_sym_cmp_item_s4;

  // Resolve state
  reg gx_sym_cand_eq_q;
  reg gx_sym_found_q;
  reg [GX_NSYM_W-1:0] gx_sym_found_sym_q;
  reg [GX_NSTORE_W-1:0] gx_sym_found_ptr_q;
  reg [63:0] gx_sym_head_q;

  wire [GX_SYM_IT_W-1:0] gx_sym_dq_item;
  wire gx_sym_probe_fire;
  wire gx_sym_probe_read;
  wire gx_sym_dq_lookup;
  wire gx_sym_pipe_empty;
  wire gx_sym_bypass;
  wire gx_sym_skip_probe;
  wire gx_sym_cq_push;
  wire [GX_SYM_CQ_W-1:0] gx_sym_skip_wdata;
  wire [GX_SYM_NW_W-1:0] gx_sym_dq_nw;
  wire [GX_SYM_RQ_W-1:0] gx_sym_bypass_wdata;
  wire [GX_SYM_RQ_W-1:0] gx_sym_s4_wdata;
  wire gx_sym_walk_read;
  wire [GX_NHBKT_W-1:0] gx_sym_bucket0;
  wire [GX_NHBKT_W-1:0] gx_sym_bucket1;
  wire gx_sym_hash0_req;
  wire gx_sym_hash1_req;
  wire gx_sym_tbl_hash0;
  wire gx_sym_tbl_hash1;
  wire gx_sym_tbl_store;
  wire gx_sym_tbl_keep;
  wire [GX_NBUCKET_W-1:0] gx_sym_hash0_rdata;
  wire [GX_NBUCKET_W-1:0] gx_sym_hash1_rdata;
  wire [2*GX_NBUCKET_W-1:0] gx_sym_hash_pair;

  wire gx_sym_probe_isname_s2;
  wire gx_sym_probe_lookup_s2;
  wire [GX_SYM_LEN_W-1:0] gx_sym_probe_len_s2;
  wire [9:0] gx_sym_probe_tag_s2;
  wire [GX_SYM_CANDS-1:0] gx_sym_filter_mask;
  wire [GX_SYM_CANDS*GX_SYM_CAND_W-1:0] gx_sym_filter_cands;
  wire [GX_SYM_NW_W-1:0] gx_sym_filter_nw;
  wire [GX_SYM_CQ_W-1:0] gx_sym_cq_wdata;
  wire [GX_SYM_CQ_W-1:0] gx_sym_cq_head;
  wire [2:0] gx_sym_cq_count;
  wire gx_sym_cq_empty;
  wire gx_sym_cq_pop;
  wire [2:0] gx_sym_probe_inflight;

  wire [GX_SYM_IT_W-1:0] gx_sym_walk_item;
  wire [GX_SYM_NW_W-1:0] gx_sym_walk_nw;
  wire [GX_SYM_CANDS-1:0] gx_sym_walk_left;
  wire [GX_SYM_CANDS-1:0] gx_sym_walk_pick;
  wire [GX_SYM_CANDS-1:0] gx_sym_walk_rest;
  wire gx_sym_walk_has;
  wire gx_sym_walk_last;
  wire gx_sym_walk_end;
  wire gx_sym_walk_fire;
  wire [2:0] gx_sym_walk_inflight;
  reg [GX_NSYM_W-1:0] gx_sym_walk_sym;
  reg [GX_NSTORE_W-1:0] gx_sym_walk_ptr;
  wire [GX_NSTORE_W-1:0] gx_sym_store_raddr;
  wire gx_sym_store_req;
  wire [63:0] gx_sym_store_rdata_raw;
  wire gx_sym_ring_re;
  wire [GX_SYM_RING_AW-1:0] gx_sym_ring_raddr;
  wire [63:0] gx_sym_ring_rdata;

  wire [63:0] gx_sym_name_word_s4;
  wire [63:0] gx_sym_byte_mask_s4;
  wire [2:0] gx_sym_tail_bytes_s4;
  wire gx_sym_word_eq_s4;
  wire gx_sym_cand_eq_s4;
  wire gx_sym_hit_s4;
  wire gx_sym_found_s4;
  wire [GX_NSYM_W-1:0] gx_sym_found_sym_s4;
  wire [GX_NSTORE_W-1:0] gx_sym_found_ptr_s4;
  wire [63:0] gx_sym_head_s4;
  wire gx_sym_single_s4;
  wire gx_sym_cmp_lookup_s4;
  wire [GX_SYM_W-1:0] gx_sym_result_s4;
  wire gx_sym_rq_push;
  wire [GX_SYM_RQ_W-1:0] gx_sym_rq_wdata;
  wire [GX_SYM_RQ_W-1:0] gx_sym_rq_head;
  wire [2:0] gx_sym_rq_count;
  wire gx_sym_rq_empty;

  integer cand_index;
  genvar entry_index;

  assign gx_sym_dq_item = {
    gx_sym_dq_match,
    gx_sym_dq_chk,
    gx_sym_dq_isname,
    gx_sym_dq_event,
    gx_sym_dq_off,
    gx_sym_dq_status,
    gx_sym_dq_code,
    gx_sym_dq_isval,
    gx_sym_dq_refmask,
    gx_sym_dq_nbytes,
    gx_sym_dq_word,
    gx_sym_dq_len,
    gx_sym_dq_crc,
    gx_sym_dq_start
  };

  // Send an item that needs no lookup past the empty stages, and probe the others
  assign gx_sym_dq_lookup = gx_sym_dq_isname && !gx_sym_dq_chk;
  assign gx_sym_pipe_empty = !gx_sym_probe_valid_s1 && !gx_sym_probe_valid_s2 && gx_sym_cq_empty &&
      !gx_sym_cmp_valid_s3 && !gx_sym_cmp_valid_s4;
  assign gx_sym_bypass = gx_sym_dq_valid && !gx_sym_dq_lookup && gx_sym_pipe_empty &&
      (gx_sym_rq_count != GX_SYM_RQ_DEPTH[2:0]);
  assign gx_sym_probe_inflight = {2'b00, gx_sym_probe_valid_s1} + {2'b00, gx_sym_probe_valid_s2};
  assign gx_sym_skip_probe = gx_sym_dq_valid && !gx_sym_dq_lookup && !gx_sym_bypass &&
      !gx_sym_probe_valid_s1 && !gx_sym_probe_valid_s2 &&
      (gx_sym_cq_count != GX_SYM_CQ_DEPTH[2:0]);
  assign gx_sym_probe_fire = gx_sym_dq_valid && !gx_sym_bypass && !gx_sym_skip_probe &&
      (gx_sym_cq_count + gx_sym_probe_inflight < GX_SYM_CQ_DEPTH[2:0]);
  assign gx_sym_probe_read = gx_sym_probe_fire && gx_sym_dq_lookup;
  assign gx_sym_dq_pop = gx_sym_probe_fire || gx_sym_bypass || gx_sym_skip_probe;
  assign gx_sym_dq_nw = {1'b0, gx_sym_dq_len[GX_SYM_LEN_W-1:3]} +
      {{(GX_SYM_NW_W - 1) {1'b0}}, (gx_sym_dq_len[2:0] != 3'd0)};
  assign gx_sym_bucket0 = gx_sym_dq_crc[GX_NHBKT_W-1:0];
  assign gx_sym_bucket1 = gx_sym_dq_crc[2*GX_NHBKT_W-1:GX_NHBKT_W];

  // Share the memory ports with the table bus
  //
  // The datapath reads, never the table request, steer the addresses, so that a reset in the
  // cycle of a table write changes only the enables.
  assign gx_sym_tbl_hash0 = gx_sym_tbl_go && (gx_csr_tbl_sel == GX_TBL_NAME_HASH0);
  assign gx_sym_tbl_hash1 = gx_sym_tbl_go && (gx_csr_tbl_sel == GX_TBL_NAME_HASH1);
  assign gx_sym_tbl_store = gx_sym_tbl_go && (gx_csr_tbl_sel == GX_TBL_NAME_STORE);
  assign gx_sym_hash0_req = gx_sym_tbl_hash0 || gx_sym_probe_read;
  assign gx_sym_hash1_req = gx_sym_tbl_hash1 || gx_sym_probe_read;

  gx_ram_1rw #(
      .DEPTH(GX_NHBKT),
      .WIDTH(GX_NBUCKET_W),
      .AW   (GX_NHBKT_W)
  ) u_gx_sym_hash0 (
      .clk  (clk),
      .req  (gx_sym_hash0_req),
      .we   (gx_sym_tbl_hash0 && gx_csr_tbl_we),
      .addr (gx_sym_probe_read ? gx_sym_bucket0 : gx_csr_tbl_addr[GX_NHBKT_W-1:0]),
      .wdata(gx_csr_tbl_wdata[GX_NBUCKET_W-1:0]),
      .rdata(gx_sym_hash0_rdata)
  );

  gx_ram_1rw #(
      .DEPTH(GX_NHBKT),
      .WIDTH(GX_NBUCKET_W),
      .AW   (GX_NHBKT_W)
  ) u_gx_sym_hash1 (
      .clk  (clk),
      .req  (gx_sym_hash1_req),
      .we   (gx_sym_tbl_hash1 && gx_csr_tbl_we),
      .addr (gx_sym_probe_read ? gx_sym_bucket1 : gx_csr_tbl_addr[GX_NHBKT_W-1:0]),
      .wdata(gx_csr_tbl_wdata[GX_NBUCKET_W-1:0]),
      .rdata(gx_sym_hash1_rdata)
  );

  // Move the probe down the read latency
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_sym_probe_valid_s1 <= 1'b0;
      gx_sym_probe_valid_s2 <= 1'b0;
    end else begin
      gx_sym_probe_valid_s1 <= gx_sym_probe_fire;
      gx_sym_probe_valid_s2 <= gx_sym_probe_valid_s1;
    end
  end

  always @(posedge clk) begin
    gx_sym_probe_item_s1 <= gx_sym_dq_item;
    gx_sym_probe_item_s2 <= gx_sym_probe_item_s1;
  end

  // Filter the eight entries by valid, tag and length
  assign gx_sym_probe_isname_s2 = gx_sym_probe_item_s2[GX_SYM_IT_ISNAME];
  assign gx_sym_probe_lookup_s2 = gx_sym_probe_isname_s2 && !gx_sym_probe_item_s2[GX_SYM_IT_CHK];
  assign gx_sym_probe_len_s2 = gx_sym_probe_item_s2[GX_SYM_IT_LEN+:GX_SYM_LEN_W];
  assign gx_sym_probe_tag_s2 = gx_sym_probe_item_s2[GX_SYM_IT_CRC+22+:10];
  assign gx_sym_hash_pair = {gx_sym_hash1_rdata, gx_sym_hash0_rdata};

  generate
    for (
        entry_index = 0; entry_index < GX_SYM_CANDS; entry_index = entry_index + 1
    ) begin : g_filter
      wire [GX_NENT_W-1:0] gx_sym_entry;
      assign gx_sym_entry = gx_sym_hash_pair[entry_index*GX_NENT_W+:GX_NENT_W];
      assign gx_sym_filter_mask[entry_index] = gx_sym_probe_lookup_s2 &&
          (gx_sym_probe_len_s2 != {GX_SYM_LEN_W{1'b0}}) && gx_sym_entry[GX_NE_VALID] &&
          (gx_sym_entry[GX_NE_TAG+:10] == gx_sym_probe_tag_s2) &&
          (gx_sym_entry[GX_NE_LEN+:GX_SYM_LEN_W] == gx_sym_probe_len_s2);
      assign gx_sym_filter_cands[entry_index*GX_SYM_CAND_W+:GX_SYM_CAND_W] =
          gx_sym_entry[GX_NE_SYM+:GX_SYM_CAND_W];
    end
  endgenerate

  assign gx_sym_filter_nw = {1'b0, gx_sym_probe_len_s2[GX_SYM_LEN_W-1:3]} +
      {{(GX_SYM_NW_W - 1) {1'b0}}, (gx_sym_probe_len_s2[2:0] != 3'd0)};
  assign gx_sym_cq_wdata = gx_sym_skip_probe ? gx_sym_skip_wdata : {
    gx_sym_filter_cands, gx_sym_filter_mask, gx_sym_filter_nw, gx_sym_probe_item_s2
  };

  // Queue an item that needs no probe behind the walk when no probe is in flight
  assign gx_sym_cq_push = gx_sym_probe_valid_s2 || gx_sym_skip_probe;
  assign gx_sym_skip_wdata = {
    {(GX_SYM_CANDS * GX_SYM_CAND_W) {1'b0}}, {GX_SYM_CANDS{1'b0}}, gx_sym_dq_nw, gx_sym_dq_item
  };

  gx_sym_fifo #(
      .WIDTH(GX_SYM_CQ_W),
      .DEPTH(GX_SYM_CQ_DEPTH),
      .AW   (2)
  ) u_gx_sym_cq (
      .clk(clk),
      .rst_n(rst_n),
      .gx_sym_fifo_push(gx_sym_cq_push),
      .gx_sym_fifo_wdata(gx_sym_cq_wdata),
      .gx_sym_fifo_pop(gx_sym_cq_pop),
      .gx_sym_fifo_rdata(gx_sym_cq_head),
      .gx_sym_fifo_count(gx_sym_cq_count),
      .gx_sym_fifo_empty(gx_sym_cq_empty)
  );

  // Walk the candidates word by word, lowest entry first
  assign gx_sym_walk_item = gx_sym_cq_head[GX_SYM_IT_W-1:0];
  assign gx_sym_walk_nw = gx_sym_cq_head[GX_SYM_CQ_NW+:GX_SYM_NW_W];
  assign gx_sym_walk_left = gx_sym_cq_head[GX_SYM_CQ_MASK+:GX_SYM_CANDS] & ~gx_sym_walk_done_q;
  assign gx_sym_walk_pick = gx_sym_walk_left & (~gx_sym_walk_left + 1'b1);
  assign gx_sym_walk_rest = gx_sym_walk_left & ~gx_sym_walk_pick;
  assign gx_sym_walk_has = (gx_sym_walk_left != {GX_SYM_CANDS{1'b0}});
  assign gx_sym_walk_last = ({1'b0, gx_sym_walk_word_q} + 1'b1 == gx_sym_walk_nw);
  assign gx_sym_walk_end = !gx_sym_walk_has ||
      (gx_sym_walk_last && (gx_sym_walk_rest == {GX_SYM_CANDS{1'b0}}));
  assign gx_sym_walk_inflight = {2'b00, gx_sym_cmp_valid_s3} + {2'b00, gx_sym_cmp_valid_s4};
  assign gx_sym_walk_fire = !gx_sym_cq_empty &&
      (gx_sym_rq_count + gx_sym_walk_inflight < GX_SYM_RQ_DEPTH[2:0]);
  assign gx_sym_cq_pop = gx_sym_walk_fire && gx_sym_walk_end;

  always @* begin
    gx_sym_walk_sym = {GX_NSYM_W{1'b0}};
    gx_sym_walk_ptr = {GX_NSTORE_W{1'b0}};
    for (cand_index = 0; cand_index < GX_SYM_CANDS; cand_index = cand_index + 1) begin
      if (gx_sym_walk_pick[cand_index]) begin
        gx_sym_walk_sym = gx_sym_cq_head[GX_SYM_CQ_CANDS+cand_index*GX_SYM_CAND_W+:GX_NSYM_W];
        gx_sym_walk_ptr = gx_sym_cq_head[GX_SYM_CQ_CANDS+cand_index*GX_SYM_CAND_W+GX_NSYM_W+:
            GX_NSTORE_W];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) gx_sym_walk_first_q <= 1'b1;
    else if (gx_sym_walk_fire) gx_sym_walk_first_q <= gx_sym_walk_end;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_sym_walk_done_q <= {GX_SYM_CANDS{1'b0}};
      gx_sym_walk_word_q <= {(GX_SYM_NW_W - 1) {1'b0}};
    end else if (gx_sym_walk_fire) begin
      if (gx_sym_walk_end) begin
        gx_sym_walk_done_q <= {GX_SYM_CANDS{1'b0}};
        gx_sym_walk_word_q <= {(GX_SYM_NW_W - 1) {1'b0}};
      end else if (gx_sym_walk_last) begin
        gx_sym_walk_done_q <= gx_sym_walk_done_q | gx_sym_walk_pick;
        gx_sym_walk_word_q <= {(GX_SYM_NW_W - 1) {1'b0}};
      end else begin
        gx_sym_walk_word_q <= gx_sym_walk_word_q + 1'b1;
      end
    end
  end

  // Free the ring words once the last compare read is issued, or as the item passes
  assign gx_sym_ring_freed = (gx_sym_cq_pop && gx_sym_walk_item[GX_SYM_IT_ISNAME] &&
      gx_sym_walk_nw != {GX_SYM_NW_W{1'b0}}) ? {1'b0, gx_sym_walk_nw - 1'b1} :
      ((gx_sym_bypass && gx_sym_dq_isname && gx_sym_dq_nw != {GX_SYM_NW_W{1'b0}}) ?
      {1'b0, gx_sym_dq_nw - 1'b1} : {(GX_SYM_RING_AW + 1) {1'b0}});

  // Read the store for the walk, the table and the collector, in that order. The table
  // access comes only while the walk is idle, and keeps the collector off for its whole run.
  assign gx_sym_tbl_keep = gx_sym_tbl_own && (gx_csr_tbl_sel == GX_TBL_NAME_STORE);
  assign gx_sym_walk_read = gx_sym_walk_fire && gx_sym_walk_has;
  assign gx_sym_front_grant = gx_sym_front_req && !gx_sym_tbl_keep && !gx_sym_walk_read;
  assign gx_sym_store_req = gx_sym_tbl_store || gx_sym_walk_read || gx_sym_front_grant;
  assign gx_sym_store_raddr = gx_sym_walk_read ?
      gx_sym_walk_ptr + {{(GX_NSTORE_W - GX_SYM_NW_W + 1) {1'b0}}, gx_sym_walk_word_q} :
      (gx_sym_front_grant ? gx_sym_front_addr : gx_csr_tbl_addr[GX_NSTORE_W-1:0]);

  // Read the first ring word of every looked-up name, which the tag stack keeps
  assign gx_sym_ring_re = gx_sym_walk_fire && !gx_sym_walk_last && (gx_sym_walk_has ||
      (gx_sym_walk_item[GX_SYM_IT_ISNAME] && !gx_sym_walk_item[GX_SYM_IT_CHK]));
  assign gx_sym_ring_raddr = gx_sym_walk_item[GX_SYM_IT_START+:GX_SYM_RING_AW] +
      {{(GX_SYM_RING_AW - GX_SYM_NW_W + 1) {1'b0}}, gx_sym_walk_word_q};

  gx_ram_1rw #(
      .DEPTH(GX_NSTORE),
      .WIDTH(64),
      .AW   (GX_NSTORE_W)
  ) u_gx_sym_store (
      .clk  (clk),
      .req  (gx_sym_store_req),
      .we   (gx_sym_tbl_store && gx_csr_tbl_we),
      .addr (gx_sym_store_raddr),
      .wdata(gx_csr_tbl_wdata[63:0]),
      .rdata(gx_sym_store_rdata_raw)
  );

  gx_ram_1r1w #(
      .DEPTH(GX_SYM_RING_WORDS),
      .WIDTH(64),
      .AW   (GX_SYM_RING_AW)
  ) u_gx_sym_ring (
      .clk  (clk),
      .re   (gx_sym_ring_re),
      .raddr(gx_sym_ring_raddr),
      .rdata(gx_sym_ring_rdata),
      .we   (gx_sym_ring_we),
      .waddr(gx_sym_ring_waddr),
      .wdata(gx_sym_ring_wdata)
  );

  // Return the table entry zero-extended
  always @* begin
    gx_sym_tbl_word = {GX_TBL_DATA_W{1'b0}};
    case (gx_csr_tbl_sel)
      GX_TBL_NAME_HASH0: gx_sym_tbl_word[GX_NBUCKET_W-1:0] = gx_sym_hash0_rdata;
      GX_TBL_NAME_HASH1: gx_sym_tbl_word[GX_NBUCKET_W-1:0] = gx_sym_hash1_rdata;
      GX_TBL_NAME_STORE: gx_sym_tbl_word[63:0] = gx_sym_store_rdata_raw;
      default: gx_sym_tbl_word = {GX_TBL_DATA_W{1'b0}};
    endcase
  end

  assign gx_sym_store_rdata = gx_sym_store_rdata_raw;

  // Carry the walk down the read latency
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_sym_cmp_valid_s3 <= 1'b0;
      gx_sym_cmp_valid_s4 <= 1'b0;
    end else begin
      gx_sym_cmp_valid_s3 <= gx_sym_walk_fire;
      gx_sym_cmp_valid_s4 <= gx_sym_cmp_valid_s3;
    end
  end

  always @(posedge clk) begin
    gx_sym_cmp_read_s3  <= gx_sym_walk_has;
    gx_sym_cmp_first_s3 <= (gx_sym_walk_word_q == {(GX_SYM_NW_W - 1) {1'b0}});
    gx_sym_cmp_last_s3  <= gx_sym_walk_last;
    gx_sym_cmp_end_s3   <= gx_sym_walk_end;
    gx_sym_cmp_sym_s3   <= gx_sym_walk_sym;
    gx_sym_cmp_ptr_s3   <= gx_sym_walk_ptr;
    gx_sym_cmp_amb_s3   <= (gx_sym_cq_head[GX_SYM_CQ_MASK+:GX_SYM_CANDS] != {GX_SYM_CANDS{1'b0}});
    gx_sym_cmp_head_s3  <= gx_sym_walk_first_q;
    gx_sym_cmp_item_s3  <= gx_sym_walk_item;
    gx_sym_cmp_read_s4  <= gx_sym_cmp_read_s3;
    gx_sym_cmp_first_s4 <= gx_sym_cmp_first_s3;
    gx_sym_cmp_last_s4  <= gx_sym_cmp_last_s3;
    gx_sym_cmp_end_s4   <= gx_sym_cmp_end_s3;
    gx_sym_cmp_sym_s4   <= gx_sym_cmp_sym_s3;
    gx_sym_cmp_ptr_s4   <= gx_sym_cmp_ptr_s3;
    gx_sym_cmp_amb_s4   <= gx_sym_cmp_amb_s3;
    gx_sym_cmp_head_s4  <= gx_sym_cmp_head_s3;
    gx_sym_cmp_item_s4  <= gx_sym_cmp_item_s3;
  end

  // Compare eight bytes, masking the tail past the name length
  assign gx_sym_tail_bytes_s4 = gx_sym_cmp_item_s4[GX_SYM_IT_LEN+:3];
  assign gx_sym_byte_mask_s4 = (!gx_sym_cmp_last_s4 || gx_sym_tail_bytes_s4 == 3'd0) ?
      {64{1'b1}} : ~({64{1'b1}} << {gx_sym_tail_bytes_s4, 3'b000});

  assign gx_sym_name_word_s4 = gx_sym_cmp_last_s4 ? gx_sym_cmp_item_s4[GX_SYM_IT_WORD+:64] :
      gx_sym_ring_rdata;
  assign gx_sym_word_eq_s4 = (((gx_sym_store_rdata_raw ^ gx_sym_name_word_s4) &
      gx_sym_byte_mask_s4) == 64'd0);
  assign gx_sym_cand_eq_s4 = (gx_sym_cmp_first_s4 || gx_sym_cand_eq_q) && gx_sym_word_eq_s4;
  assign gx_sym_hit_s4 = gx_sym_cmp_valid_s4 && gx_sym_cmp_read_s4 && gx_sym_cmp_last_s4 &&
      gx_sym_cand_eq_s4 && !gx_sym_found_q;
  assign gx_sym_found_s4 = gx_sym_found_q || gx_sym_hit_s4;
  assign gx_sym_found_sym_s4 = gx_sym_hit_s4 ? gx_sym_cmp_sym_s4 : gx_sym_found_sym_q;
  assign gx_sym_found_ptr_s4 = gx_sym_hit_s4 ? gx_sym_cmp_ptr_s4 : gx_sym_found_ptr_q;

  // Keep the first word of the name, from the ring or the tail
  assign gx_sym_single_s4 = (gx_sym_cmp_item_s4[GX_SYM_IT_LEN+:GX_SYM_LEN_W] <= 8'd8);
  assign gx_sym_cmp_lookup_s4 = gx_sym_cmp_item_s4[GX_SYM_IT_ISNAME] &&
      !gx_sym_cmp_item_s4[GX_SYM_IT_CHK];
  assign gx_sym_head_s4 = !gx_sym_cmp_head_s4 ? gx_sym_head_q :
      (gx_sym_single_s4 ? gx_sym_cmp_item_s4[GX_SYM_IT_WORD+:64] : gx_sym_ring_rdata);
  assign gx_sym_result_s4 = !gx_sym_cmp_item_s4[GX_SYM_IT_ISNAME] ? {GX_SYM_W{1'b0}} :
      (gx_sym_found_s4 ? {1'b0, gx_sym_found_sym_s4} : GX_SYM_UNKNOWN[GX_SYM_W-1:0]);

  // Keep the match across the words and candidates of one name
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_sym_cand_eq_q   <= 1'b0;
      gx_sym_found_q     <= 1'b0;
      gx_sym_found_sym_q <= {GX_NSYM_W{1'b0}};
      gx_sym_found_ptr_q <= {GX_NSTORE_W{1'b0}};
      gx_sym_head_q      <= 64'd0;
    end else if (gx_sym_cmp_valid_s4) begin
      if (gx_sym_cmp_read_s4) gx_sym_cand_eq_q <= gx_sym_cand_eq_s4;
      gx_sym_found_q     <= gx_sym_found_s4 && !gx_sym_cmp_end_s4;
      gx_sym_found_sym_q <= gx_sym_found_sym_s4;
      gx_sym_found_ptr_q <= gx_sym_found_ptr_s4;
      if (gx_sym_cmp_lookup_s4) gx_sym_head_q <= gx_sym_head_s4;
    end
  end

  // Queue the resolved item for the checks
  assign gx_sym_rq_push = (gx_sym_cmp_valid_s4 && gx_sym_cmp_end_s4) || gx_sym_bypass;
  assign gx_sym_rq_wdata = gx_sym_bypass ? gx_sym_bypass_wdata : gx_sym_s4_wdata;
  assign gx_sym_s4_wdata = {
    gx_sym_cmp_item_s4[GX_SYM_IT_MATCH],
    gx_sym_cmp_item_s4[GX_SYM_IT_CHK],
    gx_sym_cmp_lookup_s4 && gx_sym_cmp_amb_s4,
    gx_sym_found_s4 ? gx_sym_found_ptr_s4 : {GX_NSTORE_W{1'b0}},
    gx_sym_cmp_lookup_s4 ? gx_sym_head_s4 : 64'd0,
    gx_sym_cmp_item_s4[GX_SYM_IT_EVENT+:4],
    gx_sym_cmp_item_s4[GX_SYM_IT_OFF+:GX_OFF_W],
    gx_sym_cmp_item_s4[GX_SYM_IT_STATUS+:2],
    gx_sym_cmp_item_s4[GX_SYM_IT_CODE+:4],
    gx_sym_cmp_item_s4[GX_SYM_IT_ISVAL],
    gx_sym_cmp_item_s4[GX_SYM_IT_REFMASK+:GX_W],
    gx_sym_cmp_item_s4[GX_SYM_IT_NBYTES+:3],
    gx_sym_cmp_item_s4[GX_SYM_IT_ISNAME] ? {8 * GX_W{1'b0}} :
        gx_sym_cmp_item_s4[GX_SYM_IT_WORD+:8*GX_W],
    gx_sym_result_s4,
    gx_sym_cmp_item_s4[GX_SYM_IT_LEN+:GX_SYM_LEN_W],
    gx_sym_cmp_item_s4[GX_SYM_IT_CRC+:32]
  };
  assign gx_sym_bypass_wdata = {
    gx_sym_dq_match,
    gx_sym_dq_chk,
    1'b0,
    {GX_NSTORE_W{1'b0}},
    64'd0,
    gx_sym_dq_event,
    gx_sym_dq_off,
    gx_sym_dq_status,
    gx_sym_dq_code,
    gx_sym_dq_isval,
    gx_sym_dq_refmask,
    gx_sym_dq_nbytes,
    gx_sym_dq_isname ? {8 * GX_W{1'b0}} : gx_sym_dq_word[8*GX_W-1:0],
    gx_sym_dq_isname ? GX_SYM_UNKNOWN[GX_SYM_W-1:0] : {GX_SYM_W{1'b0}},
    gx_sym_dq_len,
    gx_sym_dq_crc
  };

  gx_sym_fifo #(
      .WIDTH(GX_SYM_RQ_W),
      .DEPTH(GX_SYM_RQ_DEPTH),
      .AW   (2)
  ) u_gx_sym_rq (
      .clk(clk),
      .rst_n(rst_n),
      .gx_sym_fifo_push(gx_sym_rq_push),
      .gx_sym_fifo_wdata(gx_sym_rq_wdata),
      .gx_sym_fifo_pop(gx_sym_res_pop),
      .gx_sym_fifo_rdata(gx_sym_rq_head),
      .gx_sym_fifo_count(gx_sym_rq_count),
      .gx_sym_fifo_empty(gx_sym_rq_empty)
  );

  assign gx_sym_res_valid = !gx_sym_rq_empty;
  assign gx_sym_res_event = gx_sym_rq_head[GX_SYM_RQ_EVENT+:4];
  assign gx_sym_res_off = gx_sym_rq_head[GX_SYM_RQ_OFF+:GX_OFF_W];
  assign gx_sym_res_status = gx_sym_rq_head[GX_SYM_RQ_STATUS+:2];
  assign gx_sym_res_code = gx_sym_rq_head[GX_SYM_RQ_CODE+:4];
  assign gx_sym_res_isval = gx_sym_rq_head[GX_SYM_RQ_ISVAL];
  assign gx_sym_res_refmask = gx_sym_rq_head[GX_SYM_RQ_REFMASK+:GX_W];
  assign gx_sym_res_nbytes = gx_sym_rq_head[GX_SYM_RQ_NBYTES+:3];
  assign gx_sym_res_data = gx_sym_rq_head[GX_SYM_RQ_DATA+:8*GX_W];
  assign gx_sym_res_sym = gx_sym_rq_head[GX_SYM_RQ_SYM+:GX_SYM_W];
  assign gx_sym_res_len = gx_sym_rq_head[GX_SYM_RQ_LEN+:GX_SYM_LEN_W];
  assign gx_sym_res_crc = gx_sym_rq_head[GX_SYM_RQ_CRC+:32];
  assign gx_sym_res_head = gx_sym_rq_head[GX_SYM_RQ_HEAD+:64];
  assign gx_sym_res_ptr = gx_sym_rq_head[GX_SYM_RQ_PTR+:GX_NSTORE_W];
  assign gx_sym_res_amb = gx_sym_rq_head[GX_SYM_RQ_AMB];
  assign gx_sym_res_chk = gx_sym_rq_head[GX_SYM_RQ_CHK];
  assign gx_sym_res_match = gx_sym_rq_head[GX_SYM_RQ_MATCH];

  assign gx_sym_lookup_idle = !gx_sym_probe_valid_s1 && !gx_sym_probe_valid_s2 &&
      gx_sym_cq_empty && !gx_sym_cmp_valid_s3 && !gx_sym_cmp_valid_s4 && gx_sym_rq_empty;

endmodule
