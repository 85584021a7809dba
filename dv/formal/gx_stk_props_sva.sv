// Active-state stack properties
module gx_stk_props_sva #(
    parameter int STATE_W = 14,
    parameter int SPW = 4,
    parameter int DEPTH = 256,
    parameter int DEPTH_W = 9,
    parameter int ACTIVE = 8192,
    parameter int USED_W = 14,
    parameter int SL_AW = 12,
    parameter int SL_WORDS = 2305,
    parameter int WORD_W = 60
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   gx_nfa_op_valid,
    input logic                   gx_stk_op_ready,
    input logic                   gx_nfa_op_begin,
    input logic                   gx_nfa_op_commit,
    input logic                   gx_nfa_op_pop,
    input logic                   gx_nfa_op_reset,
    input logic [        SPW-1:0] gx_nfa_op_mask,
    input logic [        SPW-1:0] gx_nfa_op_marks,
    input logic [SPW*STATE_W-1:0] gx_nfa_op_states,
    input logic                   gx_stk_cm_valid,
    input logic                   gx_stk_cm_ovf,
    input logic [     USED_W-1:0] gx_stk_cm_count,
    input logic [    DEPTH_W-1:0] gx_stk_depth,
    input logic                   gx_stk_open_q,
    input logic [      SL_AW-1:0] gx_stk_wptr_q,
    input logic [     USED_W-1:0] gx_stk_used_q,
    input logic                   gx_stk_full_we,
    input logic [      SL_AW-1:0] gx_stk_full_addr,
    input logic [     WORD_W-1:0] gx_stk_full_data,
    input logic                   gx_stk_tail_we,
    input logic [      SL_AW-1:0] gx_stk_tail_addr,
    input logic [     WORD_W-1:0] gx_stk_tail_data,
    input logic [      SL_AW-1:0] gx_stk_rp_q,
    input logic                   gx_stk_fw_re,
    input logic                   gx_stk_sl_re,
    input logic [     WORD_W-1:0] gx_stk_fw_word,
    input logic [     WORD_W-1:0] gx_stk_sl_rdata,
    input logic                   gx_stk_p2_v_q
);

  localparam int SLOT_W = STATE_W + 1;

  wire op_fire = gx_nfa_op_valid && gx_stk_op_ready;

  // Follow each operation to the append stage
  logic [2:0] s_v;
  logic [2:0] s_begin;
  logic [2:0] s_commit;
  logic [2:0] s_pop;
  logic [2:0] s_reset;
  logic [SPW-1:0] s_mask[3];
  logic [SPW-1:0] s_marks[3];
  logic [SPW*STATE_W-1:0] s_states[3];
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) s_v <= '0;
    else s_v <= {s_v[1:0], op_fire};
  end
  always_ff @(posedge clk) begin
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

  wire a_v = s_v[2];
  wire a_begin = a_v && s_begin[2];
  wire a_commit = a_v && s_commit[2];
  wire a_pop = a_v && s_pop[2];
  wire a_reset = a_v && s_reset[2];

  // Model the stack: the distinct marked targets and every unmarked one of a segment
  int offered[int];
  bit marked[int];
  int written[int];
  int seg_count;
  int seg_size[DEPTH + 2];
  int top;
  bit clean;
  bit check_commit;
  bit expect_ovf;
  int expect_count;
  bit once_held;


  function automatic void count_word(input logic [WORD_W-1:0] word);
    for (int k = 0; k < SPW; k++) begin
      if (word[k*SLOT_W]) begin
        automatic int state = int'(word[k*SLOT_W+1+:STATE_W]);
        written[state] = written.exists(state) ? written[state] + 1 : 1;
      end
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      offered.delete();
      marked.delete();
      written.delete();
      seg_count <= 0;
      top <= 0;
      clean <= 1'b1;
      check_commit <= 1'b0;
    end else begin
      check_commit <= 1'b0;
      if (a_v) begin
        automatic int count = a_begin ? 0 : seg_count;
        automatic int base = 1;
        automatic bit once = 1'b1;
        if (a_begin) begin
          offered.delete();
          marked.delete();
          written.delete();
        end
        for (int i = 0; i < SPW; i++) begin
          if (s_mask[2][i]) begin
            automatic int state = int'(s_states[2][i*STATE_W+:STATE_W]);
            if (!s_marks[2][i] || !marked.exists(state)) count++;
            if (s_marks[2][i]) marked[state] = 1'b1;
            else offered[state] = offered.exists(state) ? offered[state] + 1 : 1;
          end
        end
        if (gx_stk_full_we) count_word(gx_stk_full_data);
        if (gx_stk_tail_we) count_word(gx_stk_tail_data);
        seg_count <= count;
        if (a_commit) begin
          for (int d = 1; d <= top; d++) base += seg_size[d];
          foreach (marked[state]) begin
            if (!offered.exists(state)) offered[state] = 0;
          end
          foreach (offered[state]) begin
            automatic int want = offered[state] + (marked.exists(state) ? 1 : 0);
            if (!written.exists(state) || written[state] != want) once = 1'b0;
          end
          foreach (written[state]) begin
            if (!offered.exists(state)) once = 1'b0;
          end
          check_commit <= clean;
          expect_ovf <= base + count > ACTIVE;
          expect_count <= count;
          once_held <= once;
          if (base + count > ACTIVE) clean <= 1'b0;
          seg_size[top+1] <= count;
          top <= top + 1;
        end
        if (a_pop) top <= top - 1;
        if (a_reset) begin
          top   <= 0;
          clean <= 1'b1;
        end
      end
    end
  end

  // Check that the depth is zero after every reset operation, whatever came before
  reset_depth_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
    a_reset |=> gx_stk_depth == '0 && !gx_stk_open_q && gx_stk_wptr_q == '0 &&
      gx_stk_used_q == USED_W'(1));

  reset_model_depth :
  assert property (@(posedge clk) disable iff (!rst_n) int'(gx_stk_depth) == top);

  // Check that a committed segment holds every state it was sent once, and nothing else
  once_every_state :
  assert property (@(posedge clk) disable iff (!rst_n)
    check_commit && !expect_ovf |-> once_held);

  // Check that OVERFLOW comes exactly when the active entries would be passed, and the count
  ovf_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
    check_commit |-> gx_stk_cm_valid && gx_stk_cm_ovf == expect_ovf);

  ovf_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    check_commit && !expect_ovf |-> int'(gx_stk_cm_count) == expect_count);

  // Keep a copy of the list and of which words were written since the pointer last fell to them
  logic [WORD_W-1:0] shadow[SL_WORDS];
  bit shadow_ok[SL_WORDS];
  logic [1:0] ram_read;
  logic [SL_AW-1:0] ram_addr[2];

  logic [SL_AW-1:0] wptr_before;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (shadow_ok[a]) shadow_ok[a] = 1'b0;
      ram_read <= '0;
      wptr_before <= '0;
    end else begin
      wptr_before <= gx_stk_wptr_q;
      if (gx_stk_wptr_q < wptr_before) begin
        for (int a = int'(gx_stk_wptr_q); a < int'(wptr_before); a++) shadow_ok[a] = 1'b0;
      end
      if (gx_stk_full_we) begin
        shadow[gx_stk_full_addr] <= gx_stk_full_data;
        shadow_ok[gx_stk_full_addr] = 1'b1;
      end
      if (gx_stk_tail_we) begin
        shadow[gx_stk_tail_addr] <= gx_stk_tail_data;
        shadow_ok[gx_stk_tail_addr] = 1'b1;
      end
      ram_read <= {ram_read[0], gx_stk_sl_re};
      ram_addr[0] <= gx_stk_rp_q;
      ram_addr[1] <= ram_addr[0];
    end
  end

  // Check that every word read was written, and comes out as it was written
  read_written :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_stk_fw_re || gx_stk_sl_re |-> shadow_ok[gx_stk_rp_q]);

  read_buffer_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_stk_fw_re |-> gx_stk_fw_word == shadow[gx_stk_rp_q]);

  read_list_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    gx_stk_p2_v_q |-> ram_read[1] && gx_stk_sl_rdata == shadow[ram_addr[1]]);

endmodule

bind gx_stk gx_stk_props_sva #(
    .STATE_W (STATE_W),
    .SPW     (SPW),
    .DEPTH   (DEPTH),
    .DEPTH_W (DEPTH_W),
    .ACTIVE  (ACTIVE),
    .USED_W  (USED_W),
    .SL_AW   (SL_AW),
    .SL_WORDS(SL_WORDS),
    .WORD_W  (WORD_W)
) u_gx_stk_props_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .gx_nfa_op_valid (gx_nfa_op_valid),
    .gx_stk_op_ready (gx_stk_op_ready),
    .gx_nfa_op_begin (gx_nfa_op_begin),
    .gx_nfa_op_commit(gx_nfa_op_commit),
    .gx_nfa_op_pop   (gx_nfa_op_pop),
    .gx_nfa_op_reset (gx_nfa_op_reset),
    .gx_nfa_op_mask  (gx_nfa_op_mask),
    .gx_nfa_op_marks (gx_nfa_op_marks),
    .gx_nfa_op_states(gx_nfa_op_states),
    .gx_stk_cm_valid (gx_stk_cm_valid),
    .gx_stk_cm_ovf   (gx_stk_cm_ovf),
    .gx_stk_cm_count (gx_stk_cm_count),
    .gx_stk_depth    (gx_stk_depth),
    .gx_stk_open_q   (gx_stk_open_q),
    .gx_stk_wptr_q   (gx_stk_wptr_q),
    .gx_stk_used_q   (gx_stk_used_q),
    .gx_stk_full_we  (gx_stk_word_out),
    .gx_stk_full_addr(gx_stk_wptr_q),
    .gx_stk_full_data(gx_stk_full_data),
    .gx_stk_tail_we  (gx_stk_flush),
    .gx_stk_tail_addr(gx_stk_wptr_after),
    .gx_stk_tail_data(gx_stk_flush_data),
    .gx_stk_rp_q     (u_list.gx_stk_rp_q),
    .gx_stk_fw_re    (u_list.gx_stk_fw_re),
    .gx_stk_sl_re    (u_list.gx_stk_sl_re),
    .gx_stk_fw_word  (u_list.gx_stk_oq_in[WORD_W-1:0]),
    .gx_stk_sl_rdata (u_list.gx_stk_sl_rdata),
    .gx_stk_p2_v_q   (u_list.gx_stk_p2_v_q)
);
