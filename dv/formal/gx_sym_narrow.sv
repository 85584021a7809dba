// Tag stack check with one-bit identities
module gx_sym_narrow #(
    parameter int OFF_W = 25,
    parameter int SYM_W = 11
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             gx_sym_res_valid,
    output logic             gx_sym_res_pop,
    input  logic [      3:0] gx_sym_res_event,
    input  logic [OFF_W-1:0] gx_sym_res_off,
    input  logic [      1:0] gx_sym_res_status,
    input  logic [      3:0] gx_sym_res_code,
    input  logic             gx_sym_res_isval,
    input  logic             gx_sym_res_refmask,
    input  logic [      2:0] gx_sym_res_nbytes,
    input  logic [      7:0] gx_sym_res_data,
    input  logic             gx_sym_res_name_bit,
    input  logic             gx_sym_res_entry_bit,
    input  logic             gx_sym_res_chk,
    input  logic             gx_sym_res_match,
    input  logic [      6:0] gx_sym_peek_level,
    output logic             gx_sym_tok_valid,
    input  logic             gx_prd_tok_ready,
    output logic             gx_sym_credit_ret
);

  // Tie every identity bit but the lowest to zero, and the rest of the entry to a second bit.
  // The stage only stores, moves and compares entries, so a wrong entry still shows when the
  // witness level holds the only one.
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
      .gx_sym_res_sym    (SYM_W'(0)),
      .gx_sym_res_len    (8'd0),
      .gx_sym_res_crc    ({31'd0, gx_sym_res_name_bit}),
      .gx_sym_res_head   ({63'd0, gx_sym_res_entry_bit}),
      .gx_sym_res_ptr    ('0),
      .gx_sym_res_amb    (gx_sym_res_entry_bit),
      .gx_sym_res_chk    (gx_sym_res_chk),
      .gx_sym_res_match  (gx_sym_res_match),
      .gx_sym_peek_level (gx_sym_peek_level),
      .gx_sym_peek_valid (),
      .gx_sym_peek_entry (),
      .gx_sym_start_taken(),
      .gx_sym_tok_valid  (gx_sym_tok_valid),
      .gx_prd_tok_ready  (gx_prd_tok_ready),
      .gx_sym_tok_data   (),
      .gx_sym_tok_nbytes (),
      .gx_sym_tok_isval  (),
      .gx_sym_tok_refmask(),
      .gx_sym_tok_event  (),
      .gx_sym_tok_off    (),
      .gx_sym_tok_status (),
      .gx_sym_tok_code   (),
      .gx_sym_tok_sym    (),
      .gx_sym_credit_ret (gx_sym_credit_ret),
      .gx_sym_check_idle ()
  );

endmodule
