// Name resolver
module gx_sym (
    clk,
    rst_n,
    gx_lex_tok_valid,
    gx_sym_tok_ready,
    gx_lex_tok_data,
    gx_lex_tok_nbytes,
    gx_lex_tok_isval,
    gx_lex_tok_refmask,
    gx_lex_tok_event,
    gx_lex_tok_off,
    gx_lex_tok_status,
    gx_lex_tok_code,
    gx_sym_tok_valid,
    gx_prd_tok_ready,
    gx_sym_tok_data,
    gx_sym_tok_nbytes,
    gx_sym_tok_isval,
    gx_sym_tok_refmask,
    gx_sym_tok_event,
    gx_sym_tok_off,
    gx_sym_tok_status,
    gx_sym_tok_code,
    gx_sym_tok_sym,
    gx_csr_tbl_req,
    gx_csr_tbl_we,
    gx_csr_tbl_sel,
    gx_csr_tbl_addr,
    gx_csr_tbl_wdata,
    gx_sym_tbl_ack,
    gx_sym_tbl_rdata,
    gx_sym_credit_ret,
    gx_sym_idle
);

  `include "gx_params.vh"
  `include "gx_sym_entry.vh"

  localparam GX_SYM_RING_AW = 6;
  localparam GX_SYM_RING_WORDS = 1 << GX_SYM_RING_AW;
  localparam GX_SYM_TBL_AW = (GX_NSTORE_W > GX_NHBKT_W) ? GX_NSTORE_W : GX_NHBKT_W;
  localparam GX_SYM_TBL_DW = (GX_NBUCKET_W > 64) ? GX_NBUCKET_W : 64;

  // Name item queue fields
  localparam GX_SYM_DQ_START = 0;
  localparam GX_SYM_DQ_CRC = GX_SYM_DQ_START + GX_SYM_RING_AW;
  localparam GX_SYM_DQ_LEN = GX_SYM_DQ_CRC + 32;
  localparam GX_SYM_DQ_WORD = GX_SYM_DQ_LEN + GX_SYM_LEN_W;
  localparam GX_SYM_DQ_NBYTES = GX_SYM_DQ_WORD + 64;
  localparam GX_SYM_DQ_REFMASK = GX_SYM_DQ_NBYTES + 3;
  localparam GX_SYM_DQ_ISVAL = GX_SYM_DQ_REFMASK + GX_W;
  localparam GX_SYM_DQ_CODE = GX_SYM_DQ_ISVAL + 1;
  localparam GX_SYM_DQ_STATUS = GX_SYM_DQ_CODE + 4;
  localparam GX_SYM_DQ_OFF = GX_SYM_DQ_STATUS + 2;
  localparam GX_SYM_DQ_EVENT = GX_SYM_DQ_OFF + GX_OFF_W;
  localparam GX_SYM_DQ_ISNAME = GX_SYM_DQ_EVENT + 4;
  localparam GX_SYM_DQ_CHK = GX_SYM_DQ_ISNAME + 1;
  localparam GX_SYM_DQ_KNOWN = GX_SYM_DQ_CHK + 1;
  localparam GX_SYM_DQ_BYTES_OK = GX_SYM_DQ_KNOWN + 1;
  localparam GX_SYM_DQ_LEN_EQ = GX_SYM_DQ_BYTES_OK + 1;
  localparam GX_SYM_DQ_OPEN_CRC = GX_SYM_DQ_LEN_EQ + 1;
  localparam GX_SYM_DQ_W = GX_SYM_DQ_OPEN_CRC + 32;

  input wire clk;
  input wire rst_n;
  input wire gx_lex_tok_valid;
  output wire gx_sym_tok_ready;
  input wire [8*GX_W-1:0] gx_lex_tok_data;
  input wire [2:0] gx_lex_tok_nbytes;
  input wire gx_lex_tok_isval;
  input wire [GX_W-1:0] gx_lex_tok_refmask;
  input wire [3:0] gx_lex_tok_event;
  input wire [GX_OFF_W-1:0] gx_lex_tok_off;
  input wire [1:0] gx_lex_tok_status;
  input wire [3:0] gx_lex_tok_code;
  output wire gx_sym_tok_valid;
  input wire gx_prd_tok_ready;
  output wire [8*GX_W-1:0] gx_sym_tok_data;
  output wire [2:0] gx_sym_tok_nbytes;
  output wire gx_sym_tok_isval;
  output wire [GX_W-1:0] gx_sym_tok_refmask;
  output wire [3:0] gx_sym_tok_event;
  output wire [GX_OFF_W-1:0] gx_sym_tok_off;
  output wire [1:0] gx_sym_tok_status;
  output wire [3:0] gx_sym_tok_code;
  output wire [GX_SYM_W-1:0] gx_sym_tok_sym;
  input wire gx_csr_tbl_req;
  input wire gx_csr_tbl_we;
  input wire [3:0] gx_csr_tbl_sel;
  // Address bits above the largest table and data bits above its entry are never used
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [GX_TBL_ADDR_W-1:0] gx_csr_tbl_addr;
  input wire [GX_TBL_DATA_W-1:0] gx_csr_tbl_wdata;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire gx_sym_tbl_ack;
  output wire [GX_TBL_DATA_W-1:0] gx_sym_tbl_rdata;
  output wire gx_sym_credit_ret;
  output wire gx_sym_idle;

  // Collector state
  reg gx_sym_in_name_q;
  reg [GX_SYM_LEN_W-1:0] gx_sym_len_q;
  reg [31:0] gx_sym_crc_q;
  reg [63:0] gx_sym_asm_q;
  reg [3:0] gx_sym_pos_q;
  reg [GX_SYM_RING_AW-1:0] gx_sym_start_q;
  reg [GX_SYM_RING_AW-1:0] gx_sym_wptr_q;
  reg [GX_SYM_RING_AW:0] gx_sym_name_words_q;
  reg [GX_SYM_RING_AW:0] gx_sym_ring_count_q;

  // Table access state
  reg [1:0] gx_sym_tbl_pipe_q;
  reg gx_sym_tbl_hold_q;
  reg gx_sym_tbl_own_q;

  wire gx_sym_tok_fire;
  wire gx_sym_in_isname_ev;
  wire gx_sym_in_isother_ev;
  wire gx_sym_in_namebytes;
  wire [GX_W-1:0] gx_sym_in_keep;
  wire [8*GX_W-1:0] gx_sym_in_data;
  wire [8*GX_W-1:0] gx_sym_in_namedata;
  wire [2:0] gx_sym_in_namecount;
  wire [31:0] gx_sym_crc_seed;
  wire [31:0] gx_sym_crc_next;
  wire [63:0] gx_sym_asm_base;
  wire [3:0] gx_sym_pos_base;
  wire [127:0] gx_sym_asm_join;
  wire [4:0] gx_sym_pos_sum;
  wire gx_sym_spill;
  wire [63:0] gx_sym_asm_next;
  wire [3:0] gx_sym_pos_next;
  wire [GX_SYM_LEN_W-1:0] gx_sym_len_sum;
  wire [GX_SYM_RING_AW-1:0] gx_sym_start_cur;
  wire gx_sym_discard;
  wire gx_sym_ring_we;
  wire [GX_SYM_RING_AW:0] gx_sym_ring_freed;
  wire [GX_SYM_RING_AW:0] gx_sym_ring_rewind;

  wire gx_sym_dq_push;
  wire gx_sym_dq_pop;
  wire [GX_SYM_DQ_W-1:0] gx_sym_dq_wdata;
  wire [GX_SYM_DQ_W-1:0] gx_sym_dq_head;
  wire [1:0] gx_sym_dq_count;
  wire gx_sym_dq_empty;

  wire gx_sym_tbl_mine;
  wire gx_sym_tbl_busy;
  wire gx_sym_tbl_go;
  wire [GX_TBL_DATA_W-1:0] gx_sym_tbl_word;

  wire gx_sym_front_chk;
  wire gx_sym_front_known;
  wire gx_sym_front_bytes_ok;
  wire gx_sym_front_len_eq;
  wire [31:0] gx_sym_front_crc;
  wire gx_sym_front_req;
  wire [GX_NSTORE_W-1:0] gx_sym_front_addr;
  wire gx_sym_front_grant;
  wire [63:0] gx_sym_store_rdata;
  wire [GX_DEPTH_W-1:0] gx_sym_peek_level;
  wire gx_sym_peek_valid;
  wire [GX_SYM_ENTRY_W-1:0] gx_sym_peek_entry;
  wire gx_sym_start_taken;
  wire gx_sym_dq_match;

  wire gx_sym_res_valid;
  wire gx_sym_res_pop;
  wire [3:0] gx_sym_res_event;
  wire [GX_OFF_W-1:0] gx_sym_res_off;
  wire [1:0] gx_sym_res_status;
  wire [3:0] gx_sym_res_code;
  wire gx_sym_res_isval;
  wire [GX_W-1:0] gx_sym_res_refmask;
  wire [2:0] gx_sym_res_nbytes;
  wire [8*GX_W-1:0] gx_sym_res_data;
  wire [GX_SYM_W-1:0] gx_sym_res_sym;
  wire [GX_SYM_LEN_W-1:0] gx_sym_res_len;
  wire [31:0] gx_sym_res_crc;
  wire [63:0] gx_sym_res_head;
  wire [GX_NSTORE_W-1:0] gx_sym_res_ptr;
  wire gx_sym_res_amb;
  wire gx_sym_res_chk;
  wire gx_sym_res_match;
  wire gx_sym_lookup_idle;
  wire gx_sym_check_idle;

  genvar byte_index;

  // Classify the incoming token
  assign gx_sym_tok_fire = gx_lex_tok_valid && gx_sym_tok_ready;
  assign gx_sym_in_isname_ev = (gx_lex_tok_event == GX_EV_STAG_NAME) ||
      (gx_lex_tok_event == GX_EV_STAG) || (gx_lex_tok_event == GX_EV_ATTR_NAME) ||
      (gx_lex_tok_event == GX_EV_ETAG);
  assign gx_sym_in_isother_ev = (gx_lex_tok_event != GX_EV_NONE) && !gx_sym_in_isname_ev;
  assign gx_sym_in_namebytes = !gx_lex_tok_isval && (gx_lex_tok_nbytes != 3'd0);

  // Clear the bytes past the count
  generate
    for (byte_index = 0; byte_index < GX_W; byte_index = byte_index + 1) begin : g_keep
      assign gx_sym_in_keep[byte_index] = (gx_lex_tok_nbytes > byte_index);
      assign gx_sym_in_data[8*byte_index+:8] = gx_lex_tok_data[8*byte_index+:8] &
          {8{gx_sym_in_keep[byte_index]}};
    end
  endgenerate

  assign gx_sym_in_namedata = gx_sym_in_namebytes ? gx_sym_in_data : {8 * GX_W{1'b0}};
  assign gx_sym_in_namecount = gx_sym_in_namebytes ? gx_lex_tok_nbytes : 3'd0;

  // Run the CRC over the name bytes
  assign gx_sym_crc_seed = gx_sym_in_name_q ? gx_sym_crc_q : 32'hFFFF_FFFF;

  gx_crc32c #(
      .NB(GX_W)
  ) u_gx_sym_crc (
      .crc_in (gx_sym_crc_seed),
      .data   (gx_sym_in_namedata),
      .count  (gx_sym_in_namecount),
      .crc_out(gx_sym_crc_next)
  );

  // Pack the bytes into store-sized words. A word goes to the ring only when the next word's
  // bytes arrive, so the tail stays with the item and a token writes at most one word.
  assign gx_sym_asm_base = gx_sym_in_name_q ? gx_sym_asm_q : 64'd0;
  assign gx_sym_pos_base = gx_sym_in_name_q ? gx_sym_pos_q : 4'd0;
  assign gx_sym_asm_join = {64'd0, gx_sym_asm_base} |
      ({{(128 - 8 * GX_W) {1'b0}}, gx_sym_in_namedata} << {gx_sym_pos_base, 3'b000});
  assign gx_sym_pos_sum = {1'b0, gx_sym_pos_base} + {2'b00, gx_sym_in_namecount};
  assign gx_sym_spill = (gx_sym_pos_sum > 5'd8);
  assign gx_sym_asm_next = gx_sym_spill ? gx_sym_asm_join[127:64] : gx_sym_asm_join[63:0];
  assign gx_sym_pos_next = gx_sym_spill ? gx_sym_pos_sum[3:0] - 4'd8 : gx_sym_pos_sum[3:0];
  assign gx_sym_len_sum = (gx_sym_in_name_q ? gx_sym_len_q : {GX_SYM_LEN_W{1'b0}}) +
      {{(GX_SYM_LEN_W - 3) {1'b0}}, gx_sym_in_namecount};
  assign gx_sym_start_cur = gx_sym_in_name_q ? gx_sym_start_q : gx_sym_wptr_q;

  // Drop a name that another event cut off
  assign gx_sym_discard = gx_sym_tok_fire && gx_sym_in_isother_ev &&
      (gx_sym_in_name_q || gx_sym_in_namebytes);
  assign gx_sym_ring_we = gx_sym_tok_fire && gx_sym_spill && !gx_sym_discard;
  assign gx_sym_ring_rewind = gx_sym_discard ? gx_sym_name_words_q : {(GX_SYM_RING_AW + 1) {1'b0}};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_sym_in_name_q    <= 1'b0;
      gx_sym_len_q        <= {GX_SYM_LEN_W{1'b0}};
      gx_sym_crc_q        <= 32'd0;
      gx_sym_pos_q        <= 4'd0;
      gx_sym_start_q      <= {GX_SYM_RING_AW{1'b0}};
      gx_sym_wptr_q       <= {GX_SYM_RING_AW{1'b0}};
      gx_sym_name_words_q <= {(GX_SYM_RING_AW + 1) {1'b0}};
    end else if (gx_sym_tok_fire) begin
      if (gx_sym_in_isname_ev || gx_sym_discard) begin
        gx_sym_in_name_q    <= 1'b0;
        gx_sym_pos_q        <= 4'd0;
        gx_sym_name_words_q <= {(GX_SYM_RING_AW + 1) {1'b0}};
        if (gx_sym_discard) gx_sym_wptr_q <= gx_sym_start_cur;
        else if (gx_sym_spill) gx_sym_wptr_q <= gx_sym_wptr_q + 1'b1;
      end else if (gx_sym_in_namebytes) begin
        gx_sym_in_name_q <= 1'b1;
        gx_sym_len_q     <= gx_sym_len_sum;
        gx_sym_crc_q     <= gx_sym_crc_next;
        gx_sym_pos_q     <= gx_sym_pos_next;
        gx_sym_start_q   <= gx_sym_start_cur;
        if (gx_sym_spill) begin
          gx_sym_wptr_q       <= gx_sym_wptr_q + 1'b1;
          gx_sym_name_words_q <= gx_sym_name_words_q + 1'b1;
        end
      end
    end
  end

  // Hold the partial word
  always @(posedge clk) begin
    if (gx_sym_tok_fire && gx_sym_in_namebytes) gx_sym_asm_q <= gx_sym_asm_next;
  end

  // Count the ring words in use
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) gx_sym_ring_count_q <= {(GX_SYM_RING_AW + 1) {1'b0}};
    else
      gx_sym_ring_count_q <= gx_sym_ring_count_q + {{GX_SYM_RING_AW{1'b0}}, gx_sym_ring_we} -
          gx_sym_ring_freed - gx_sym_ring_rewind;
  end

  // Queue names and passing tokens in order
  assign gx_sym_dq_push = gx_sym_tok_fire && (gx_lex_tok_event != GX_EV_NONE ||
      (gx_lex_tok_isval && gx_lex_tok_nbytes != 3'd0));

  assign gx_sym_dq_wdata[GX_SYM_DQ_START+:GX_SYM_RING_AW] = gx_sym_start_cur;
  assign gx_sym_dq_wdata[GX_SYM_DQ_CRC+:32] = ~gx_sym_crc_next;
  assign gx_sym_dq_wdata[GX_SYM_DQ_LEN+:GX_SYM_LEN_W] = gx_sym_len_sum;
  assign gx_sym_dq_wdata[GX_SYM_DQ_WORD+:64] = gx_sym_in_isname_ev ? gx_sym_asm_next :
      (gx_lex_tok_isval ? {{(64 - 8 * GX_W) {1'b0}}, gx_sym_in_data} : 64'd0);
  assign gx_sym_dq_wdata[GX_SYM_DQ_NBYTES+:3] = (!gx_sym_in_isname_ev && gx_lex_tok_isval) ?
      gx_lex_tok_nbytes : 3'd0;
  assign gx_sym_dq_wdata[GX_SYM_DQ_REFMASK+:GX_W] = (!gx_sym_in_isname_ev && gx_lex_tok_isval) ?
      gx_lex_tok_refmask & gx_sym_in_keep : {GX_W{1'b0}};
  assign gx_sym_dq_wdata[GX_SYM_DQ_ISVAL] = !gx_sym_in_isname_ev && gx_lex_tok_isval;
  assign gx_sym_dq_wdata[GX_SYM_DQ_CODE+:4] = gx_lex_tok_code;
  assign gx_sym_dq_wdata[GX_SYM_DQ_STATUS+:2] = gx_lex_tok_status;
  assign gx_sym_dq_wdata[GX_SYM_DQ_OFF+:GX_OFF_W] = gx_lex_tok_off;
  assign gx_sym_dq_wdata[GX_SYM_DQ_EVENT+:4] = gx_lex_tok_event;
  assign gx_sym_dq_wdata[GX_SYM_DQ_ISNAME] = gx_sym_in_isname_ev;
  assign gx_sym_dq_wdata[GX_SYM_DQ_CHK] = gx_sym_front_chk;
  assign gx_sym_dq_wdata[GX_SYM_DQ_KNOWN] = gx_sym_front_known;
  assign gx_sym_dq_wdata[GX_SYM_DQ_BYTES_OK] = gx_sym_front_bytes_ok;
  assign gx_sym_dq_wdata[GX_SYM_DQ_LEN_EQ] = gx_sym_front_len_eq;
  assign gx_sym_dq_wdata[GX_SYM_DQ_OPEN_CRC+:32] = gx_sym_front_crc;

  // Compare end tags against the open element as their bytes arrive
  gx_sym_front u_gx_sym_front (
      .clk                  (clk),
      .rst_n                (rst_n),
      .gx_sym_tok_fire      (gx_sym_tok_fire),
      .gx_sym_in_event      (gx_lex_tok_event),
      .gx_sym_in_isname_ev  (gx_sym_in_isname_ev),
      .gx_sym_in_namebytes  (gx_sym_in_namebytes),
      .gx_sym_spill         (gx_sym_spill),
      .gx_sym_spill_word    (gx_sym_asm_join[63:0]),
      .gx_sym_tail_word     (gx_sym_asm_next),
      .gx_sym_name_words    (gx_sym_in_name_q ? gx_sym_name_words_q :
                             {(GX_SYM_RING_AW + 1) {1'b0}}),
      .gx_sym_len_sum       (gx_sym_len_sum),
      .gx_sym_start_taken   (gx_sym_start_taken),
      .gx_sym_peek_level    (gx_sym_peek_level),
      .gx_sym_peek_valid    (gx_sym_peek_valid),
      .gx_sym_peek_entry    (gx_sym_peek_entry),
      .gx_sym_front_req     (gx_sym_front_req),
      .gx_sym_front_addr    (gx_sym_front_addr),
      .gx_sym_front_grant   (gx_sym_front_grant),
      .gx_sym_store_rdata   (gx_sym_store_rdata),
      .gx_sym_front_chk     (gx_sym_front_chk),
      .gx_sym_front_known   (gx_sym_front_known),
      .gx_sym_front_bytes_ok(gx_sym_front_bytes_ok),
      .gx_sym_front_len_eq  (gx_sym_front_len_eq),
      .gx_sym_front_crc     (gx_sym_front_crc)
  );

  // Finish the verdict of a checked end tag at the head of the queue
  assign gx_sym_dq_match = gx_sym_dq_head[GX_SYM_DQ_KNOWN] ? gx_sym_dq_head[GX_SYM_DQ_BYTES_OK] :
      (gx_sym_dq_head[GX_SYM_DQ_LEN_EQ] &&
      (gx_sym_dq_head[GX_SYM_DQ_CRC+:32] == gx_sym_dq_head[GX_SYM_DQ_OPEN_CRC+:32]));

  gx_sym_fifo #(
      .WIDTH(GX_SYM_DQ_W),
      .DEPTH(2),
      .AW   (1)
  ) u_gx_sym_dq (
      .clk(clk),
      .rst_n(rst_n),
      .gx_sym_fifo_push(gx_sym_dq_push),
      .gx_sym_fifo_wdata(gx_sym_dq_wdata),
      .gx_sym_fifo_pop(gx_sym_dq_pop),
      .gx_sym_fifo_rdata(gx_sym_dq_head),
      .gx_sym_fifo_count(gx_sym_dq_count),
      .gx_sym_fifo_empty(gx_sym_dq_empty)
  );

  // Take tokens while the queue and the ring have room
  assign gx_sym_tok_ready = (gx_sym_dq_count != 2'd2) &&
      (gx_sym_ring_count_q != GX_SYM_RING_WORDS[GX_SYM_RING_AW:0]) && !gx_sym_tbl_mine &&
      !gx_sym_tbl_busy;

  // Serve the table bus while drained
  assign gx_sym_tbl_mine = gx_csr_tbl_req && (gx_csr_tbl_sel == GX_TBL_NAME_HASH0 ||
      gx_csr_tbl_sel == GX_TBL_NAME_HASH1 || gx_csr_tbl_sel == GX_TBL_NAME_STORE);
  assign gx_sym_tbl_busy = (gx_sym_tbl_pipe_q != 2'b00) || gx_sym_tbl_hold_q;
  assign gx_sym_tbl_go = gx_sym_tbl_mine && gx_sym_tbl_own_q && !gx_sym_tbl_busy && gx_sym_idle;

  // Copy the request into a flop without reset, which keeps the store's collector off the
  // store address. An access waits one cycle for it, so that a reset in the cycle of a table
  // write changes only the enables.
  always @(posedge clk) begin
    gx_sym_tbl_own_q <= gx_sym_tbl_mine;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gx_sym_tbl_pipe_q <= 2'b00;
      gx_sym_tbl_hold_q <= 1'b0;
    end else begin
      gx_sym_tbl_pipe_q <= {gx_sym_tbl_pipe_q[0], gx_sym_tbl_go};
      gx_sym_tbl_hold_q <= gx_sym_tbl_pipe_q[1];
    end
  end

  assign gx_sym_tbl_ack = gx_sym_tbl_pipe_q[1];
  assign gx_sym_tbl_rdata = (gx_sym_tbl_ack && !gx_csr_tbl_we) ? gx_sym_tbl_word :
      {GX_TBL_DATA_W{1'b0}};

  gx_sym_lookup u_gx_sym_lookup (
      .clk               (clk),
      .rst_n             (rst_n),
      .gx_sym_dq_valid   (!gx_sym_dq_empty),
      .gx_sym_dq_pop     (gx_sym_dq_pop),
      .gx_sym_dq_isname  (gx_sym_dq_head[GX_SYM_DQ_ISNAME]),
      .gx_sym_dq_event   (gx_sym_dq_head[GX_SYM_DQ_EVENT+:4]),
      .gx_sym_dq_off     (gx_sym_dq_head[GX_SYM_DQ_OFF+:GX_OFF_W]),
      .gx_sym_dq_status  (gx_sym_dq_head[GX_SYM_DQ_STATUS+:2]),
      .gx_sym_dq_code    (gx_sym_dq_head[GX_SYM_DQ_CODE+:4]),
      .gx_sym_dq_isval   (gx_sym_dq_head[GX_SYM_DQ_ISVAL]),
      .gx_sym_dq_refmask (gx_sym_dq_head[GX_SYM_DQ_REFMASK+:GX_W]),
      .gx_sym_dq_nbytes  (gx_sym_dq_head[GX_SYM_DQ_NBYTES+:3]),
      .gx_sym_dq_word    (gx_sym_dq_head[GX_SYM_DQ_WORD+:64]),
      .gx_sym_dq_len     (gx_sym_dq_head[GX_SYM_DQ_LEN+:GX_SYM_LEN_W]),
      .gx_sym_dq_crc     (gx_sym_dq_head[GX_SYM_DQ_CRC+:32]),
      .gx_sym_dq_start   (gx_sym_dq_head[GX_SYM_DQ_START+:GX_SYM_RING_AW]),
      .gx_sym_dq_chk     (gx_sym_dq_head[GX_SYM_DQ_CHK]),
      .gx_sym_dq_match   (gx_sym_dq_match),
      .gx_sym_ring_we    (gx_sym_ring_we),
      .gx_sym_ring_waddr (gx_sym_wptr_q),
      .gx_sym_ring_wdata (gx_sym_asm_join[63:0]),
      .gx_sym_ring_freed (gx_sym_ring_freed),
      .gx_sym_tbl_go     (gx_sym_tbl_go),
      .gx_sym_tbl_own    (gx_sym_tbl_own_q),
      .gx_csr_tbl_we     (gx_csr_tbl_we),
      .gx_csr_tbl_sel    (gx_csr_tbl_sel),
      .gx_csr_tbl_addr   (gx_csr_tbl_addr[GX_SYM_TBL_AW-1:0]),
      .gx_csr_tbl_wdata  (gx_csr_tbl_wdata[GX_SYM_TBL_DW-1:0]),
      .gx_sym_tbl_word   (gx_sym_tbl_word),
      .gx_sym_front_req  (gx_sym_front_req),
      .gx_sym_front_addr (gx_sym_front_addr),
      .gx_sym_front_grant(gx_sym_front_grant),
      .gx_sym_store_rdata(gx_sym_store_rdata),
      .gx_sym_res_valid  (gx_sym_res_valid),
      .gx_sym_res_pop    (gx_sym_res_pop),
      .gx_sym_res_event  (gx_sym_res_event),
      .gx_sym_res_off    (gx_sym_res_off),
      .gx_sym_res_status (gx_sym_res_status),
      .gx_sym_res_code   (gx_sym_res_code),
      .gx_sym_res_isval  (gx_sym_res_isval),
      .gx_sym_res_refmask(gx_sym_res_refmask),
      .gx_sym_res_nbytes (gx_sym_res_nbytes),
      .gx_sym_res_data   (gx_sym_res_data),
      .gx_sym_res_sym    (gx_sym_res_sym),
      .gx_sym_res_len    (gx_sym_res_len),
      .gx_sym_res_crc    (gx_sym_res_crc),
      .gx_sym_res_head   (gx_sym_res_head),
      .gx_sym_res_ptr    (gx_sym_res_ptr),
      .gx_sym_res_amb    (gx_sym_res_amb),
      .gx_sym_res_chk    (gx_sym_res_chk),
      .gx_sym_res_match  (gx_sym_res_match),
      .gx_sym_lookup_idle(gx_sym_lookup_idle)
  );

  gx_sym_check u_gx_sym_check (
      .clk               (clk),
      .rst_n             (rst_n),
      .gx_sym_res_valid  (gx_sym_res_valid),
      .gx_sym_res_pop    (gx_sym_res_pop),
      .gx_sym_res_event  (gx_sym_res_event),
      .gx_sym_res_off    (gx_sym_res_off),
      .gx_sym_res_status (gx_sym_res_status),
      .gx_sym_res_code   (gx_sym_res_code),
      .gx_sym_res_isval  (gx_sym_res_isval),
      .gx_sym_res_refmask(gx_sym_res_refmask),
      .gx_sym_res_nbytes (gx_sym_res_nbytes),
      .gx_sym_res_data   (gx_sym_res_data),
      .gx_sym_res_sym    (gx_sym_res_sym),
      .gx_sym_res_len    (gx_sym_res_len),
      .gx_sym_res_crc    (gx_sym_res_crc),
      .gx_sym_res_head   (gx_sym_res_head),
      .gx_sym_res_ptr    (gx_sym_res_ptr),
      .gx_sym_res_amb    (gx_sym_res_amb),
      .gx_sym_res_chk    (gx_sym_res_chk),
      .gx_sym_res_match  (gx_sym_res_match),
      .gx_sym_peek_level (gx_sym_peek_level),
      .gx_sym_peek_valid (gx_sym_peek_valid),
      .gx_sym_peek_entry (gx_sym_peek_entry),
      .gx_sym_start_taken(gx_sym_start_taken),
      .gx_sym_tok_valid  (gx_sym_tok_valid),
      .gx_prd_tok_ready  (gx_prd_tok_ready),
      .gx_sym_tok_data   (gx_sym_tok_data),
      .gx_sym_tok_nbytes (gx_sym_tok_nbytes),
      .gx_sym_tok_isval  (gx_sym_tok_isval),
      .gx_sym_tok_refmask(gx_sym_tok_refmask),
      .gx_sym_tok_event  (gx_sym_tok_event),
      .gx_sym_tok_off    (gx_sym_tok_off),
      .gx_sym_tok_status (gx_sym_tok_status),
      .gx_sym_tok_code   (gx_sym_tok_code),
      .gx_sym_tok_sym    (gx_sym_tok_sym),
      .gx_sym_credit_ret (gx_sym_credit_ret),
      .gx_sym_check_idle (gx_sym_check_idle)
  );

  assign gx_sym_idle = !gx_sym_in_name_q && gx_sym_dq_empty && gx_sym_lookup_idle &&
      gx_sym_check_idle;

endmodule
