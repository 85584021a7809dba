// Active-state stack proof
module gx_stk_props #(
    parameter int STATE_W = 3,
    parameter int SPW = 2,
    parameter int DBANKS = 2,
    parameter int DEPTH = 3,
    parameter int DEPTH_W = 2,
    parameter int ACTIVE = 6,
    parameter int USED_W = 4,
    parameter int SL_AW = 3,
    parameter int WORD_W = 8,
    parameter int SEQ_W = 2,
    parameter int FWD = 2,
    parameter int DD_WORDS = 2,
    parameter int DD_AW = 1,
    parameter int DD_W = 8,
    parameter int DD_PACK_W = 1,
    parameter int DD_SEL_W = 1,
    parameter int GEN_BITS = 3
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     gx_nfa_op_valid,
    input logic                     gx_stk_op_ready,
    input logic                     gx_nfa_op_begin,
    input logic                     gx_nfa_op_commit,
    input logic                     gx_nfa_op_pop,
    input logic                     gx_nfa_op_reset,
    input logic [          SPW-1:0] gx_nfa_op_mask,
    input logic [          SPW-1:0] gx_nfa_op_marks,
    input logic [  SPW*STATE_W-1:0] gx_nfa_op_states,
    input logic                     gx_stk_cm_valid,
    input logic                     gx_stk_cm_ovf,
    input logic [       USED_W-1:0] gx_stk_cm_count,
    input logic                     gx_nfa_rd_req,
    input logic [      DEPTH_W-1:0] gx_nfa_rd_depth,
    input logic                     gx_nfa_rd_live,
    input logic [        SEQ_W-1:0] gx_nfa_rd_seq,
    input logic                     gx_stk_pw_valid,
    input logic                     gx_nfa_pw_ready,
    input logic                     gx_stk_pw_last,
    input logic [      DEPTH_W-1:0] gx_stk_depth,
    input logic                     gx_stk_v_s3,
    input logic                     gx_stk_reset_s3,
    input logic [          SPW-1:0] gx_stk_mask_s3,
    input logic [  SPW*STATE_W-1:0] gx_stk_states_s3,
    input logic                     gx_stk_open_q,
    input logic [        SL_AW-1:0] gx_stk_wptr_q,
    input logic [       USED_W-1:0] gx_stk_used_q,
    input logic [       USED_W-1:0] gx_stk_count_q,
    input logic                     gx_stk_ovf_q,
    input logic [       USED_W-1:0] gx_stk_seg_used_q[DEPTH+1],
    input logic [        SL_AW-1:0] gx_stk_seg_start_q[DEPTH+1],
    input logic                     gx_stk_full_we,
    input logic [        SL_AW-1:0] gx_stk_full_addr,
    input logic [       WORD_W-1:0] gx_stk_full_data,
    input logic                     gx_stk_tail_we,
    input logic [        SL_AW-1:0] gx_stk_tail_addr,
    input logic [       WORD_W-1:0] gx_stk_tail_data,
    input logic [              1:0] gx_stk_rd_state_q,
    input logic [        SL_AW-1:0] gx_stk_rp_q,
    input logic                     gx_stk_fw_re,
    input logic                     gx_stk_sl_re,
    input logic [       WORD_W-1:0] gx_stk_fw_word,
    input logic [       WORD_W-1:0] gx_stk_sl_rdata,
    input logic                     gx_stk_p2_v_q,
    input logic                     gx_stk_ready,
    input logic                     gx_stk_fw_v_q[FWD],
    input logic [        SL_AW-1:0] gx_stk_fw_tag_q[FWD],
    input logic [       WORD_W-1:0] gx_stk_fw_data_q[FWD],
    input logic [       DBANKS-1:0] gx_stk_lk_s2,
    input logic [       DBANKS-1:0] gx_stk_hit,
    input logic [       DBANKS-1:0] gx_stk_fwd1_s2,
    input logic [       DBANKS-1:0] gx_stk_fwd2_s2,
    input logic [       DBANKS-1:0] gx_stk_sw_s2,
    input logic [       DBANKS-1:0] gx_stk_lk_s1,
    input logic [       DBANKS-1:0] gx_stk_sw_s1,
    input logic [       DBANKS-1:0] gx_stk_wr1_v_q,
    input logic [        DD_AW-1:0] gx_stk_wr1_addr_q[DBANKS],
    input logic [         DD_W-1:0] gx_stk_wr1_data_q[DBANKS],
    input logic [         DD_W-1:0] gx_stk_dd_view[DBANKS],
    input logic [        DD_AW-1:0] gx_stk_dda_s1[DBANKS],
    input logic [        DD_AW-1:0] gx_stk_dda_s2[DBANKS],
    input logic [         DD_W-1:0] dd0_mem[DD_WORDS],
    input logic                     dd0_we_q,
    input logic [        DD_AW-1:0] dd0_waddr_q,
    input logic [         DD_W-1:0] dd0_wdata_q,
    input logic                     dd0_re_q,
    input logic [        DD_AW-1:0] dd0_raddr_q,
    input logic [         DD_W-1:0] dd1_mem[DD_WORDS],
    input logic                     dd1_we_q,
    input logic [        DD_AW-1:0] dd1_waddr_q,
    input logic [         DD_W-1:0] dd1_wdata_q,
    input logic                     dd1_re_q,
    input logic [        DD_AW-1:0] dd1_raddr_q,
    input logic [     GEN_BITS-1:0] gx_stk_gen_q,
    input logic [     GEN_BITS-1:0] gx_stk_lap_gen_q[DBANKS],
    input logic [        DD_AW-1:0] gx_stk_sw_ptr_q[DBANKS],
    input logic [     GEN_BITS-1:0] gx_stk_gen_s2,
    input logic [     GEN_BITS-1:0] gx_stk_gen_s1,
    input logic [     DD_SEL_W-1:0] gx_stk_lke_s2[DBANKS]
);

  localparam int SLOT_W = STATE_W + 1;
  localparam int DB_W = $clog2(DBANKS);
  localparam int CW = USED_W + 1;
  localparam logic [1:0] RD_IDLE = 2'd0;
  localparam logic [1:0] RD_SYNC = 2'd1;

  // Choose a witness state, its marking and a witness list word. The flops have no initial
  // value and hold it, so the solver may pick any value at the start of the trace.
  logic [STATE_W-1:0] wit_state;
  logic               wit_marked;
  logic [  SL_AW-1:0] wit_addr;
  always @(posedge clk) begin
    wit_state  <= wit_state;
    wit_marked <= wit_marked;
    wit_addr   <= wit_addr;
  end

  // Reset once at the start of the trace
  logic started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  restart_once :
  assume property (@(posedge clk) started == rst_n);

  logic op_fire;
  assign op_fire = gx_nfa_op_valid && gx_stk_op_ready && rst_n;

  // Hold a stalled operation
  logic                   op_stalled = 1'b0;
  logic [            3:0] held_kind;
  logic [        SPW-1:0] held_mask;
  logic [        SPW-1:0] held_marks;
  logic [SPW*STATE_W-1:0] held_states;
  always @(posedge clk) begin
    op_stalled  <= gx_nfa_op_valid && !gx_stk_op_ready && rst_n;
    held_kind   <= {gx_nfa_op_begin, gx_nfa_op_commit, gx_nfa_op_pop, gx_nfa_op_reset};
    held_mask   <= gx_nfa_op_mask;
    held_marks  <= gx_nfa_op_marks;
    held_states <= gx_nfa_op_states;
  end

  env_op_held :
  assume property (@(posedge clk)
      !op_stalled || (gx_nfa_op_valid &&
                      {gx_nfa_op_begin, gx_nfa_op_commit, gx_nfa_op_pop, gx_nfa_op_reset} ==
                      held_kind && gx_nfa_op_mask == held_mask &&
                      gx_nfa_op_marks == held_marks && gx_nfa_op_states == held_states));

  // Assume at most one marked target per dedup bank in an operation
  logic two_in_bank;
  always_comb begin
    two_in_bank = 1'b0;
    for (int i = 0; i < SPW; i++) begin
      for (int k = i + 1; k < SPW; k++) begin
        if (gx_nfa_op_mask[i] && gx_nfa_op_marks[i] && gx_nfa_op_mask[k] && gx_nfa_op_marks[k] &&
            gx_nfa_op_states[i*STATE_W+:DB_W] == gx_nfa_op_states[k*STATE_W+:DB_W])
          two_in_bank = 1'b1;
      end
    end
  end

  env_one_marked_per_bank :
  assume property (@(posedge clk) !gx_nfa_op_valid || !two_in_bank);

  // Operations in the order gx_nfa sends them, tracked as they are accepted
  logic [DEPTH_W-1:0] acc_top = '0;
  logic               acc_open = 1'b0;
  logic [  SEQ_W-1:0] acc_seq = '0;
  logic [DEPTH_W-1:0] acc_newest = '0;
  logic               acc_newest_ok = 1'b0;
  always @(posedge clk) begin
    if (op_fire) begin
      if (gx_nfa_op_begin) begin
        acc_open <= 1'b1;
        acc_seq <= acc_seq + 1'b1;
        acc_newest <= acc_top + 1'b1;
        acc_newest_ok <= 1'b1;
      end
      if (gx_nfa_op_commit) begin
        acc_open <= 1'b0;
        acc_top  <= acc_top + 1'b1;
      end
      if (gx_nfa_op_pop) begin
        acc_top <= acc_top - 1'b1;
        if (acc_newest == acc_top) acc_newest_ok <= 1'b0;
      end
      if (gx_nfa_op_reset) begin
        acc_top <= '0;
        acc_open <= 1'b0;
        acc_newest_ok <= 1'b0;
      end
    end
  end

  env_op_kinds_apart :
  assume property (@(posedge clk)
      !gx_nfa_op_valid || ((gx_nfa_op_pop || gx_nfa_op_reset) ?
      (gx_nfa_op_mask == '0 && !gx_nfa_op_begin && !gx_nfa_op_commit &&
       !(gx_nfa_op_pop && gx_nfa_op_reset)) : 1'b1));

  env_begin_on_room :
  assume property (@(posedge clk)
      !gx_nfa_op_valid || !gx_nfa_op_begin || (!acc_open && acc_top < DEPTH_W'(DEPTH)));

  env_commit_when_open :
  assume property (@(posedge clk)
      !gx_nfa_op_valid || !gx_nfa_op_commit || acc_open || gx_nfa_op_begin);

  env_append_when_open :
  assume property (@(posedge clk)
      !gx_nfa_op_valid || gx_nfa_op_mask == '0 || acc_open || gx_nfa_op_begin);

  env_pop_committed :
  assume property (@(posedge clk)
      !gx_nfa_op_valid || !gx_nfa_op_pop || (acc_top != '0 && !acc_open));

  // Assume an unmarked witness is sent at most once per segment, and always with its marking
  logic [SPW-1:0] wit_slot;
  always_comb begin
    for (int i = 0; i < SPW; i++)
      wit_slot[i] = gx_nfa_op_mask[i] && gx_nfa_op_states[i*STATE_W+:STATE_W] == wit_state;
  end

  logic wit_sent = 1'b0;
  always @(posedge clk) begin
    if (op_fire && (gx_nfa_op_begin || gx_nfa_op_reset)) wit_sent <= wit_slot != '0;
    else if (op_fire && wit_slot != '0) wit_sent <= 1'b1;
  end

  witenv_marking :
  assume property (@(posedge clk)
      !gx_nfa_op_valid || (wit_slot & (gx_nfa_op_marks ^ {SPW{wit_marked}})) == '0);

  witenv_unmarked_once :
  assume property (@(posedge clk)
      !gx_nfa_op_valid || wit_marked ||
      ($countones(wit_slot) <= 1 && (gx_nfa_op_begin || !wit_sent || wit_slot == '0)));

  // Reads as gx_nfa makes them: one at a time, of a segment that stays until the read ends
  logic               rd_open = 1'b0;
  logic [DEPTH_W-1:0] rd_depth = '0;
  logic [  SEQ_W-1:0] rd_seq = '0;
  logic               rd_last_taken;
  assign rd_last_taken = gx_stk_pw_valid && gx_nfa_pw_ready && gx_stk_pw_last;
  always @(posedge clk) begin
    if (gx_nfa_rd_req) begin
      rd_open  <= 1'b1;
      rd_depth <= gx_nfa_rd_depth;
      rd_seq   <= gx_nfa_rd_seq;
    end else if (rd_last_taken) begin
      rd_open <= 1'b0;
    end
  end

  // The pipeline holds no operation
  logic [1:0] fire_age = '0;
  logic       pipe_quiet;
  always @(posedge clk) fire_age <= {fire_age[0], op_fire};
  assign pipe_quiet = !gx_stk_v_s3 && fire_age == '0;

  rdenv_one_at_a_time :
  assume property (@(posedge clk) !gx_nfa_rd_req || (!rd_open && rst_n));

  // A sibling read names a committed depth once the pipeline holds no operation
  rdenv_sibling :
  assume property (@(posedge clk)
      !gx_nfa_rd_req || gx_nfa_rd_live ||
      (gx_nfa_rd_depth != '0 && gx_nfa_rd_depth <= gx_stk_depth && pipe_quiet &&
       gx_nfa_rd_depth <= acc_top));

  // A live read names the newest segment, whose begin may still be in the pipeline
  rdenv_live :
  assume property (@(posedge clk)
      !gx_nfa_rd_req || !gx_nfa_rd_live ||
      (acc_newest_ok && gx_nfa_rd_depth == acc_newest && gx_nfa_rd_seq == acc_seq));

  // While a read is open, no operation removes or reopens its segment
  logic rd_busy;
  assign rd_busy = rd_open || gx_nfa_rd_req;
  logic [DEPTH_W-1:0] busy_depth;
  assign busy_depth = gx_nfa_rd_req ? gx_nfa_rd_depth : rd_depth;

  rdenv_segment_kept :
  assume property (@(posedge clk)
      !rd_busy || !gx_nfa_op_valid ||
      (!gx_nfa_op_reset && !(gx_nfa_op_pop && acc_top <= busy_depth) &&
       !(gx_nfa_op_begin && acc_top < busy_depth)));

  // No further begin until the reader has seen the segment's own
  rdenv_waits_for_begin :
  assume property (@(posedge clk)
      !(gx_nfa_rd_req || (rd_open && gx_stk_rd_state_q == RD_SYNC)) || !gx_nfa_op_valid ||
      !gx_nfa_op_begin);

  // Follow each operation to the append stage
  logic [2:0] s_v = '0;
  logic [2:0] s_begin;
  logic [2:0] s_commit;
  logic [2:0] s_pop;
  logic [2:0] s_reset;
  logic [SPW-1:0] s_mask[3];
  logic [SPW-1:0] s_marks[3];
  logic [SPW*STATE_W-1:0] s_states[3];
  always @(posedge clk) begin
    s_v <= {s_v[1:0], op_fire};
    s_begin <= {s_begin[1:0], gx_nfa_op_begin};
    s_commit <= {s_commit[1:0], gx_nfa_op_commit};
    s_pop <= {s_pop[1:0], gx_nfa_op_pop};
    s_reset <= {s_reset[1:0], gx_nfa_op_reset};
    s_mask[0] <= gx_nfa_op_mask;
    s_marks[0] <= gx_nfa_op_marks;
    s_states[0] <= gx_nfa_op_states;
    for (int k = 1; k < 3; k++) begin
      s_mask[k] <= s_mask[k-1];
      s_marks[k] <= s_marks[k-1];
      s_states[k] <= s_states[k-1];
    end
  end

  logic a_v;
  logic a_begin;
  logic a_commit;
  logic a_pop;
  logic a_reset;
  assign a_v = s_v[2];
  assign a_begin = a_v && s_begin[2];
  assign a_commit = a_v && s_commit[2];
  assign a_pop = a_v && s_pop[2];
  assign a_reset = a_v && s_reset[2];

  // Model the stack from the states that dedup keeps, with counts that stop past the capacity
  logic [CW-1:0] seg_count = '0;
  logic [CW-1:0] seg_size[DEPTH+1];
  logic [DEPTH_W-1:0] top = '0;
  logic clean = 1'b1;
  initial for (int d = 0; d <= DEPTH; d++) seg_size[d] = '0;

  logic [CW-1:0] count_next;
  always_comb begin
    count_next = a_begin ? '0 : seg_count;
    for (int i = 0; i < SPW; i++) begin
      if (a_v && gx_stk_mask_s3[i] && count_next != '1) count_next = count_next + 1'b1;
    end
  end

  logic [CW+1:0] base;
  always_comb begin
    base = 1;
    for (int d = 1; d <= DEPTH; d++) if (d <= top) base = base + seg_size[d];
  end

  logic model_ovf;
  assign model_ovf = base + count_next > ACTIVE;

  logic check_commit = 1'b0;
  logic expect_ovf;
  logic [CW-1:0] expect_count;
  always @(posedge clk) begin
    check_commit <= a_commit && clean;
    expect_ovf <= model_ovf;
    expect_count <= count_next;
    seg_count <= count_next;
    if (a_commit) begin
      seg_size[top+1'b1] <= count_next;
      top <= top + 1'b1;
      if (model_ovf) clean <= 1'b0;
    end
    if (a_pop) top <= top - 1'b1;
    if (a_reset) begin
      top   <= '0;
      clean <= 1'b1;
    end
  end

  // Count the witness in the words the segment writes to the list
  function automatic logic [1:0] wit_in_word(input logic [WORD_W-1:0] word);
    logic [1:0] n;
    n = 2'd0;
    for (int k = 0; k < SPW; k++) begin
      if (word[k*SLOT_W] && word[k*SLOT_W+1+:STATE_W] == wit_state && n != 2'd3) n = n + 1'b1;
    end
    return n;
  endfunction

  logic [1:0] wit_written = '0;
  logic [1:0] wit_written_next;
  logic [2:0] wit_sum;
  always_comb begin
    wit_sum = {1'b0, a_begin ? 2'd0 : wit_written};
    if (gx_stk_full_we) wit_sum = wit_sum + wit_in_word(gx_stk_full_data);
    if (gx_stk_tail_we) wit_sum = wit_sum + wit_in_word(gx_stk_tail_data);
    wit_written_next = wit_sum > 3'd2 ? 2'd2 : wit_sum[1:0];
  end

  logic [SPW-1:0] wit_slot_a;
  always_comb begin
    for (int i = 0; i < SPW; i++)
      wit_slot_a[i] = s_mask[2][i] && s_states[2][i*STATE_W+:STATE_W] == wit_state;
  end

  logic wit_offered = 1'b0;
  logic wit_offered_next;
  assign wit_offered_next = (a_begin ? 1'b0 : wit_offered) || (a_v && wit_slot_a != '0);

  // Count the witness in the slots that dedup keeps
  logic [1:0] wit_kept = '0;
  logic [1:0] wit_kept_next;
  logic [2:0] kept_sum;
  always_comb begin
    kept_sum = {1'b0, a_begin ? 2'd0 : wit_kept};
    for (int i = 0; i < SPW; i++) begin
      if (a_v && gx_stk_mask_s3[i] && gx_stk_states_s3[i*STATE_W+:STATE_W] == wit_state)
        kept_sum = kept_sum + 1'b1;
    end
    wit_kept_next = kept_sum > 3'd2 ? 2'd2 : kept_sum[1:0];
  end

  logic wit_check = 1'b0;
  logic [1:0] wit_want;
  logic [1:0] wit_got;
  always @(posedge clk) begin
    if (a_v) begin
      wit_written <= wit_written_next;
      wit_offered <= wit_offered_next;
      wit_kept <= wit_kept_next;
    end
    wit_check <= a_commit;
    wit_want  <= wit_kept_next;
    wit_got   <= wit_written_next;
  end

  // Follow list reads of the witness word
  logic wit_ok = 1'b0;
  logic [WORD_W-1:0] wit_data;
  always @(posedge clk) begin
    if (gx_stk_full_we && gx_stk_full_addr == wit_addr) begin
      wit_ok   <= 1'b1;
      wit_data <= gx_stk_full_data;
    end else if (gx_stk_tail_we && gx_stk_tail_addr == wit_addr) begin
      wit_ok   <= 1'b1;
      wit_data <= gx_stk_tail_data;
    end else if (gx_stk_wptr_q <= wit_addr) begin
      wit_ok <= 1'b0;
    end
  end

  // Follow list reads of the witness word with the data written last before each read
  logic wit_ever = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) wit_ever <= 1'b0;
    else if ((gx_stk_full_we && gx_stk_full_addr == wit_addr) ||
             (gx_stk_tail_we && gx_stk_tail_addr == wit_addr))
      wit_ever <= 1'b1;
  end

  logic [1:0] ram_wit = '0;
  logic [WORD_W-1:0] ram_expect_1;
  logic [WORD_W-1:0] ram_expect_2;
  always @(posedge clk) begin
    ram_wit <= {ram_wit[0], gx_stk_sl_re && gx_stk_rp_q == wit_addr && wit_ever};
    ram_expect_1 <= wit_data;
    ram_expect_2 <= ram_expect_1;
  end

  // Check that the depth is zero after every reset operation, whatever came before
  logic reset_seen = 1'b0;
  always @(posedge clk) reset_seen <= gx_stk_v_s3 && gx_stk_reset_s3 && rst_n;

  reset_depth_zero :
  assert property (@(posedge clk)
      !reset_seen || (gx_stk_depth == '0 && !gx_stk_open_q && gx_stk_wptr_q == '0 &&
                      gx_stk_used_q == USED_W'(1)));

  reset_model_depth :
  assert property (@(posedge clk) gx_stk_depth == top);

  // Check that dedup keeps the witness once in a segment when it was sent, else not at all
  once_witness :
  assert property (@(posedge clk) !a_commit || wit_kept_next == {1'b0, wit_offered_next});

  // Check that a committed segment holds every kept witness, unless it overflowed
  append_witness :
  assert property (@(posedge clk) !wit_check || gx_stk_cm_ovf || wit_got == wit_want);

  // Check that OVERFLOW comes exactly when the kept states would pass the active entries
  ovf_exact :
  assert property (@(posedge clk) !check_commit || gx_stk_cm_ovf == expect_ovf);

  // Strengthen the overflow proof with the model's view of the used count and the table
  logic [CW+1:0] below[DEPTH+1];
  always_comb begin
    below[0] = '0;
    for (int d = 1; d <= DEPTH; d++) below[d] = below[d-1] + (d == 1 ? 1 : seg_size[d-1]);
  end

  logic rows_match;
  always_comb begin
    rows_match = 1'b1;
    for (int d = 1; d <= DEPTH; d++) begin
      if ((d <= top || (d == top + 1 && gx_stk_open_q)) &&
          (CW + 2)'(gx_stk_seg_used_q[d]) != below[d])
        rows_match = 1'b0;
    end
  end

  ovf_inv_rows :
  assert property (@(posedge clk) !clean || rows_match);

  ovf_inv_used :
  assert property (@(posedge clk)
      !clean || (CW + 2)'(gx_stk_used_q) ==
      base + (gx_stk_open_q ? (CW + 2)'(gx_stk_count_q) : '0));

  ovf_inv_count :
  assert property (@(posedge clk)
      !clean || !gx_stk_open_q || gx_stk_ovf_q || CW'(gx_stk_count_q) == seg_count);

  ovf_inv_passed :
  assert property (@(posedge clk)
      !clean || !gx_stk_open_q || !gx_stk_ovf_q || base + seg_count > ACTIVE);

  ovf_inv_depth :
  assert property (@(posedge clk) gx_stk_depth == top);

  ovf_count :
  assert property (@(posedge clk)
      !check_commit || gx_stk_cm_ovf || CW'(gx_stk_cm_count) == expect_count);

  // Check that every word read was written since the write pointer last fell to it
  read_written :
  assert property (@(posedge clk)
      !((gx_stk_fw_re || gx_stk_sl_re) && gx_stk_rp_q == wit_addr) ||
      (wit_ok && wit_addr < gx_stk_wptr_q));

  data_buffer :
  assert property (@(posedge clk)
      !(gx_stk_fw_re && gx_stk_rp_q == wit_addr) || gx_stk_fw_word == wit_data);

  data_list :
  assert property (@(posedge clk)
      !(gx_stk_p2_v_q && ram_wit[1]) || gx_stk_sl_rdata == ram_expect_2);

  // Strengthen the read proof: a buffer entry tagged with the witness word holds it
  logic buffer_match;
  always_comb begin
    buffer_match = 1'b1;
    for (int k = 0; k < FWD; k++) begin
      if (gx_stk_fw_v_q[k] && gx_stk_fw_tag_q[k] == wit_addr && gx_stk_fw_data_q[k] != wit_data)
        buffer_match = 1'b0;
    end
  end

  data_inv_buffer :
  assert property (@(posedge clk) !rst_n || buffer_match);

  // Strengthen the read proof: segment starts rise with depth up to the write pointer
  logic rows_ordered;
  always_comb begin
    rows_ordered = gx_stk_seg_start_q[1] == '0;
    for (int d = 1; d < DEPTH; d++) begin
      if (d <= int'(gx_stk_depth) && gx_stk_seg_start_q[d] > gx_stk_seg_start_q[d+1])
        rows_ordered = 1'b0;
    end
    if (int'(gx_stk_depth) < DEPTH && gx_stk_seg_start_q[gx_stk_depth+1'b1] > gx_stk_wptr_q)
      rows_ordered = 1'b0;
  end

  read_inv_rows :
  assert property (@(posedge clk) !rst_n || rows_ordered);

  read_below_pointer :
  assert property (@(posedge clk) !(wit_addr < gx_stk_wptr_q) || wit_ok);

  // Strengthen the dedup proof: the newest write of each bank is the one its memory has
  // pending once the reset sweep is done (a bank also writes while reset is asserted, which
  // the records do not see), a word in S1 is the one the memory reads, and S2 works on the
  // word as every earlier write left it. The ports name the flop memories of banks 0 and 1.
  logic [DD_W-1:0] dd0_current;
  logic [DD_W-1:0] dd1_current;
  assign dd0_current = (dd0_we_q && dd0_waddr_q == gx_stk_dda_s2[0]) ? dd0_wdata_q :
      dd0_mem[gx_stk_dda_s2[0]];
  assign dd1_current = (dd1_we_q && dd1_waddr_q == gx_stk_dda_s2[1]) ? dd1_wdata_q :
      dd1_mem[gx_stk_dda_s2[1]];

  once_inv_pending0 :
  assert property (@(posedge clk)
      !rst_n || !gx_stk_ready || (gx_stk_wr1_v_q[0] == dd0_we_q && (!dd0_we_q ||
      (dd0_waddr_q == gx_stk_wr1_addr_q[0] && dd0_wdata_q == gx_stk_wr1_data_q[0]))));

  once_inv_pending1 :
  assert property (@(posedge clk)
      !rst_n || !gx_stk_ready || (gx_stk_wr1_v_q[1] == dd1_we_q && (!dd1_we_q ||
      (dd1_waddr_q == gx_stk_wr1_addr_q[1] && dd1_wdata_q == gx_stk_wr1_data_q[1]))));

  once_inv_read0 :
  assert property (@(posedge clk)
      !rst_n || !(gx_stk_lk_s1[0] || gx_stk_sw_s1[0]) ||
      (dd0_re_q && dd0_raddr_q == gx_stk_dda_s1[0]));

  once_inv_read1 :
  assert property (@(posedge clk)
      !rst_n || !(gx_stk_lk_s1[1] || gx_stk_sw_s1[1]) ||
      (dd1_re_q && dd1_raddr_q == gx_stk_dda_s1[1]));

  once_inv_view0 :
  assert property (@(posedge clk)
      !rst_n || !(gx_stk_lk_s2[0] || gx_stk_sw_s2[0]) || gx_stk_dd_view[0] == dd0_current);

  once_inv_view1 :
  assert property (@(posedge clk)
      !rst_n || !(gx_stk_lk_s2[1] || gx_stk_sw_s2[1]) || gx_stk_dd_view[1] == dd1_current);

  // Strengthen the dedup proof with the sweep's bounds on the witness entry. The generation
  // is at most a quarter of the range past the bank's lap start L. An entry in a word that
  // the sweep cleared in this lap holds a generation from L - V on, any other from
  // L - Q - V on, and one whose word is between the sweep's read and its clear from
  // L - 2Q - V on. None is newer than the current generation.
  localparam int ENTRY_W = GEN_BITS + 1;
  localparam logic [GEN_BITS-1:0] QUARTER = GEN_BITS'(1 << (GEN_BITS - 2));
  localparam int STALE = (1 << (GEN_BITS - 1)) - 3;
  localparam logic [GEN_BITS-1:0] SLACK = GEN_BITS'(STALE > 2 ? STALE - 1 : 1);

  logic                wit_bank;
  logic [   DD_AW-1:0] wit_word;
  logic [   DD_W-1:0]  wit_line;
  logic [ENTRY_W-1:0]  wit_entry;
  logic [GEN_BITS-1:0] lap_start;
  logic                wit_in_flight;
  logic                wit_swept;
  assign wit_bank = wit_state[0];
  assign wit_word = wit_state[STATE_W-1-:DD_AW];
  always_comb begin
    if (wit_bank) wit_line = (dd1_we_q && dd1_waddr_q == wit_word) ? dd1_wdata_q : dd1_mem[wit_word];
    else wit_line = (dd0_we_q && dd0_waddr_q == wit_word) ? dd0_wdata_q : dd0_mem[wit_word];
    wit_entry = wit_line[ENTRY_W-1:0];
    if (DD_PACK_W > 0 && wit_state[DB_W]) wit_entry = wit_line[DD_W-1-:ENTRY_W];
  end
  assign lap_start = gx_stk_lap_gen_q[wit_bank];
  assign wit_in_flight = (gx_stk_sw_s1[wit_bank] && gx_stk_dda_s1[wit_bank] == wit_word) ||
      (gx_stk_sw_s2[wit_bank] && gx_stk_dda_s2[wit_bank] == wit_word);
  assign wit_swept = wit_word < gx_stk_sw_ptr_q[wit_bank] && !wit_in_flight;

  function automatic logic in_window(input logic [GEN_BITS-1:0] value,
                                  input logic [GEN_BITS-1:0] lowest);
    return GEN_BITS'(value - lowest) <= GEN_BITS'(gx_stk_gen_q - lowest);
  endfunction

  once_inv_lap0 :
  assert property (@(posedge clk)
      !rst_n || !gx_stk_ready || GEN_BITS'(gx_stk_gen_q - gx_stk_lap_gen_q[0]) <= QUARTER);

  once_inv_lap1 :
  assert property (@(posedge clk)
      !rst_n || !gx_stk_ready || GEN_BITS'(gx_stk_gen_q - gx_stk_lap_gen_q[1]) <= QUARTER);

  once_inv_swept :
  assert property (@(posedge clk)
      !rst_n || !gx_stk_ready || !wit_entry[0] || !wit_swept ||
      in_window(wit_entry[ENTRY_W-1:1], lap_start - SLACK));

  once_inv_unswept :
  assert property (@(posedge clk)
      !rst_n || !gx_stk_ready || !wit_entry[0] || wit_swept || wit_in_flight ||
      in_window(wit_entry[ENTRY_W-1:1], lap_start - QUARTER - SLACK));

  once_inv_in_flight :
  assert property (@(posedge clk)
      !rst_n || !gx_stk_ready || !wit_entry[0] || !wit_in_flight ||
      in_window(wit_entry[ENTRY_W-1:1], lap_start - 2 * QUARTER - SLACK));

  // Strengthen the dedup proof: a marked witness holds the generation of the operation in
  // S2 exactly when the witness was kept in that generation's segment. The entry holds the
  // writes up to the last cycle, so the segment is followed up to the append stage. The
  // generation of S2 is the current one less a begin in S1.
  logic [GEN_BITS-1:0] gen_s3 = '0;
  logic [GEN_BITS-1:0] kept_gen = '0;
  logic [GEN_BITS-1:0] kept_gen_next;
  logic [GEN_BITS-1:0] gen_at_s2;
  always @(posedge clk) begin
    gen_s3 <= gx_stk_gen_s2;
    if (a_v) kept_gen <= gen_s3;
  end
  assign kept_gen_next = a_v ? gen_s3 : kept_gen;
  assign gen_at_s2 = gx_stk_gen_q - GEN_BITS'(s_v[0] && s_begin[0]);

  once_inv_kept :
  assert property (@(posedge clk)
      !rst_n || !gx_stk_ready || !wit_marked || wit_kept_next == 2'd0 ||
      kept_gen_next != gen_at_s2 || (wit_entry[0] && wit_entry[ENTRY_W-1:1] == gen_at_s2));

  once_inv_current :
  assert property (@(posedge clk)
      !rst_n || !gx_stk_ready || !wit_marked || !wit_entry[0] ||
      wit_entry[ENTRY_W-1:1] != gen_at_s2 ||
      (kept_gen_next == gen_at_s2 && wit_kept_next != 2'd0));

  // Strengthen the dedup proof: the generation of each stage follows the begins behind it,
  // and a marked witness in S2 is the lookup of its bank
  logic wit_marked_s2;
  always_comb begin
    wit_marked_s2 = 1'b0;
    for (int i = 0; i < SPW; i++) begin
      if (s_mask[1][i] && s_marks[1][i] && s_states[1][i*STATE_W+:STATE_W] == wit_state)
        wit_marked_s2 = 1'b1;
    end
  end

  once_inv_gen_s1 :
  assert property (@(posedge clk)
      !rst_n || !gx_stk_ready || !s_v[0] || gx_stk_gen_s1 == gx_stk_gen_q);

  once_inv_gen_s2 :
  assert property (@(posedge clk)
      !rst_n || !gx_stk_ready || !s_v[1] || gx_stk_gen_s2 == gen_at_s2);

  once_inv_gen_s3 :
  assert property (@(posedge clk)
      !rst_n || !gx_stk_ready || !a_v ||
      gen_s3 == gen_at_s2 - GEN_BITS'(s_v[1] && s_begin[1]));

  once_inv_look :
  assert property (@(posedge clk)
      !rst_n || !gx_stk_ready || !s_v[1] || !wit_marked_s2 ||
      (gx_stk_lk_s2[wit_bank] && gx_stk_dda_s2[wit_bank] == wit_word &&
       (DD_PACK_W == 0 || gx_stk_lke_s2[wit_bank][0] == wit_state[DB_W])));

  // Reach a dedup hit on the witness, an insert into a dedup word that a write in flight
  // changed, an overflow, both read paths, a read that waits for its segment's begin and a
  // begin held by the sweep
  logic [1:0] wit_sends = '0;
  logic [1:0] wit_sends_next;
  always_comb begin
    wit_sends_next = a_begin ? 2'd0 : wit_sends;
    if (a_v && wit_slot_a != '0 && wit_sends_next != 2'd2) wit_sends_next = wit_sends_next + 1'b1;
  end
  always @(posedge clk) if (a_v) wit_sends <= wit_sends_next;

  cover_dedup_hit :
  cover property (@(posedge clk) a_commit && wit_marked && wit_sends_next == 2'd2 &&
                  wit_kept_next == 2'd1);

  cover_insert_in_flight :
  cover property (@(posedge clk)
      (gx_stk_lk_s2 & ~gx_stk_hit & (gx_stk_fwd1_s2 | gx_stk_fwd2_s2)) != '0);

  cover_overflow :
  cover property (@(posedge clk) check_commit && gx_stk_cm_ovf);

  cover_buffer_read :
  cover property (@(posedge clk) gx_stk_fw_re && gx_stk_rp_q == wit_addr);

  cover_list_read :
  cover property (@(posedge clk) gx_stk_p2_v_q && ram_wit[1]);

  cover_read_waits :
  cover property (@(posedge clk) rd_open && gx_stk_rd_state_q == RD_SYNC);

  cover_begin_held :
  cover property (@(posedge clk)
      gx_nfa_op_valid && gx_nfa_op_begin && !gx_stk_op_ready && gx_stk_ready);

endmodule

bind gx_stk gx_stk_props #(
    .STATE_W(STATE_W),
    .SPW    (SPW),
    .DBANKS (DBANKS),
    .DEPTH  (DEPTH),
    .DEPTH_W(DEPTH_W),
    .ACTIVE (ACTIVE),
    .USED_W (USED_W),
    .SL_AW  (SL_AW),
    .WORD_W (WORD_W),
    .SEQ_W  (SEQ_W),
    .FWD    (FWD),
    .DD_WORDS(DD_WORDS),
    .DD_AW  (DD_AW),
    .DD_W   (DD_W),
    .DD_PACK_W(DD_PACK_W),
    .DD_SEL_W(DD_SEL_W),
    .GEN_BITS(GEN_BITS)
) u_gx_stk_props (
    .clk              (clk),
    .rst_n            (rst_n),
    .gx_nfa_op_valid  (gx_nfa_op_valid),
    .gx_stk_op_ready  (gx_stk_op_ready),
    .gx_nfa_op_begin  (gx_nfa_op_begin),
    .gx_nfa_op_commit (gx_nfa_op_commit),
    .gx_nfa_op_pop    (gx_nfa_op_pop),
    .gx_nfa_op_reset  (gx_nfa_op_reset),
    .gx_nfa_op_mask   (gx_nfa_op_mask),
    .gx_nfa_op_marks  (gx_nfa_op_marks),
    .gx_nfa_op_states (gx_nfa_op_states),
    .gx_stk_cm_valid  (gx_stk_cm_valid),
    .gx_stk_cm_ovf    (gx_stk_cm_ovf),
    .gx_stk_cm_count  (gx_stk_cm_count),
    .gx_nfa_rd_req    (gx_nfa_rd_req),
    .gx_nfa_rd_depth  (gx_nfa_rd_depth),
    .gx_nfa_rd_live   (gx_nfa_rd_live),
    .gx_nfa_rd_seq    (gx_nfa_rd_seq),
    .gx_stk_pw_valid  (gx_stk_pw_valid),
    .gx_nfa_pw_ready  (gx_nfa_pw_ready),
    .gx_stk_pw_last   (gx_stk_pw_last),
    .gx_stk_depth     (gx_stk_depth),
    .gx_stk_v_s3      (gx_stk_v_s3),
    .gx_stk_reset_s3  (gx_stk_reset_s3),
    .gx_stk_mask_s3   (gx_stk_mask_s3),
    .gx_stk_states_s3 (gx_stk_states_s3),
    .gx_stk_open_q    (gx_stk_open_q),
    .gx_stk_wptr_q    (gx_stk_wptr_q),
    .gx_stk_used_q    (gx_stk_used_q),
    .gx_stk_count_q   (gx_stk_count_q),
    .gx_stk_ovf_q     (gx_stk_ovf_q),
    .gx_stk_seg_used_q(gx_stk_seg_used_q),
    .gx_stk_seg_start_q(gx_stk_seg_start_q),
    .gx_stk_full_we   (gx_stk_word_out),
    .gx_stk_full_addr (gx_stk_wptr_q),
    .gx_stk_full_data (gx_stk_full_data),
    .gx_stk_tail_we   (gx_stk_flush),
    .gx_stk_tail_addr (gx_stk_wptr_after),
    .gx_stk_tail_data (gx_stk_flush_data),
    .gx_stk_rd_state_q(u_list.gx_stk_rd_state_q),
    .gx_stk_rp_q      (u_list.gx_stk_rp_q),
    .gx_stk_fw_re     (u_list.gx_stk_fw_re),
    .gx_stk_sl_re     (u_list.gx_stk_sl_re),
    .gx_stk_fw_word   (u_list.gx_stk_oq_in[WORD_W-1:0]),
    .gx_stk_sl_rdata  (u_list.gx_stk_sl_rdata),
    .gx_stk_p2_v_q    (u_list.gx_stk_p2_v_q),
    .gx_stk_ready     (gx_stk_ready),
    .gx_stk_fw_v_q    (u_list.gx_stk_fw_v_q),
    .gx_stk_fw_tag_q  (u_list.gx_stk_fw_tag_q),
    .gx_stk_fw_data_q (u_list.gx_stk_fw_data_q),
    .gx_stk_lk_s2     (gx_stk_lk_s2),
    .gx_stk_hit       (gx_stk_hit),
    .gx_stk_fwd1_s2   (gx_stk_fwd1_s2),
    .gx_stk_fwd2_s2   (gx_stk_fwd2_s2),
    .gx_stk_sw_s2     (gx_stk_sw_s2),
    .gx_stk_lk_s1     (gx_stk_lk_s1),
    .gx_stk_sw_s1     (gx_stk_sw_s1),
    .gx_stk_wr1_v_q   (gx_stk_wr1_v_q),
    .gx_stk_wr1_addr_q(gx_stk_wr1_addr_q),
    .gx_stk_wr1_data_q(gx_stk_wr1_data_q),
    .gx_stk_dd_view   (gx_stk_dd_view),
    .gx_stk_dda_s1    (gx_stk_dda_s1),
    .gx_stk_dda_s2    (gx_stk_dda_s2),
    .dd0_mem          (g_dd[0].u_dd.g_flop.gx_ram_mem),
    .dd0_we_q         (g_dd[0].u_dd.g_flop.gx_ram_we_q),
    .dd0_waddr_q      (g_dd[0].u_dd.g_flop.gx_ram_waddr_q),
    .dd0_wdata_q      (g_dd[0].u_dd.g_flop.gx_ram_wdata_q),
    .dd0_re_q         (g_dd[0].u_dd.g_flop.gx_ram_re_q),
    .dd0_raddr_q      (g_dd[0].u_dd.g_flop.gx_ram_raddr_q),
    .dd1_mem          (g_dd[1].u_dd.g_flop.gx_ram_mem),
    .dd1_we_q         (g_dd[1].u_dd.g_flop.gx_ram_we_q),
    .dd1_waddr_q      (g_dd[1].u_dd.g_flop.gx_ram_waddr_q),
    .dd1_wdata_q      (g_dd[1].u_dd.g_flop.gx_ram_wdata_q),
    .dd1_re_q         (g_dd[1].u_dd.g_flop.gx_ram_re_q),
    .dd1_raddr_q      (g_dd[1].u_dd.g_flop.gx_ram_raddr_q),
    .gx_stk_gen_q     (gx_stk_gen_q),
    .gx_stk_lap_gen_q (gx_stk_lap_gen_q),
    .gx_stk_sw_ptr_q  (gx_stk_sw_ptr_q),
    .gx_stk_gen_s2    (gx_stk_gen_s2),
    .gx_stk_gen_s1    (gx_stk_gen_s1),
    .gx_stk_lke_s2    (gx_stk_lke_s2)
);
