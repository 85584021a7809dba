// End path of the ingress and the lexer

// Time the document end through each unit: from the tlast handshake to the end group
// offered to the lexer, and from the end group taken to DOC_END offered to the resolver
bit end_measure = 0;
int end_last_cycle[$];
int end_take_cycle[$];
int end_ing_cycles[$];
int end_lex_cycles[$];
bit end_group_offered = 0;
bit end_token_offered = 0;

always @(posedge clk) begin
  if (rst_n && end_measure) begin
    if (s_axis_tvalid && s_axis_tready && s_axis_tlast) end_last_cycle.push_back(cycle);
    if (gx_ing_grp_valid && gx_ing_grp_end && !end_group_offered && end_last_cycle.size() > 0) begin
      end_ing_cycles.push_back(cycle - end_last_cycle.pop_front());
    end
    end_group_offered = gx_ing_grp_valid && gx_ing_grp_end && !gx_lex_grp_ready;
    if (gx_ing_grp_valid && gx_lex_grp_ready && gx_ing_grp_end) end_take_cycle.push_back(cycle);
    if (gx_lex_tok_valid && gx_lex_tok_event == GX_EV_DOC_END && !end_token_offered &&
        end_take_cycle.size() > 0) begin
      end_lex_cycles.push_back(cycle - end_take_cycle.pop_front());
    end
    end_token_offered = gx_lex_tok_valid && gx_lex_tok_event == GX_EV_DOC_END &&
                        !gx_sym_tok_ready;
  end
end

// Send short documents one at a time with no holes, the stream always ready and prompt
// credits, and check each unit's share against the figures of the specification
task automatic run_end_path(int ing_max, int lex_max);
  string endings[$] = '{
      "</Document>",
      "</Document>\n",
      "</Document  >",
      "<a></a></Document>",
      "<Empty/></Document>",
      "<a>y</a></Document>",
      "</Document><!-- c -->",
      "</Document><?pi x?>"
  };
  int ing_worst = 0;
  int lex_worst = 0;
  hole_pct = 0;
  idle_pct = 0;
  ready_pct = 100;
  credit_delay_max = 0;
  end_measure = 1;
  for (int pad = 0; pad < 4; pad++) begin
    foreach (endings[k]) begin
      gx_case_t one[$];
      string body = "<Document><Hdr><Id>P1</Id></Hdr><Body>";
      for (int i = 0; i < 40 + pad; i++) body = {body, "x"};
      body = {body, "</Body>"};
      one.push_back(mk($sformatf("end path %0d pad %0d", k, pad), {body, endings[k]}));
      run_cases(one);
    end
  end
  end_measure = 0;
  foreach (end_ing_cycles[k]) if (end_ing_cycles[k] > ing_worst) ing_worst = end_ing_cycles[k];
  foreach (end_lex_cycles[k]) if (end_lex_cycles[k] > lex_worst) lex_worst = end_lex_cycles[k];
  $display("end path: %0d documents, ingress %0d to %0d cycles, lexer %0d to %0d cycles",
           end_lex_cycles.size(), end_ing_cycles.min()[0], ing_worst, end_lex_cycles.min()[0],
           lex_worst);
  if (end_ing_cycles.size() != 32 || end_lex_cycles.size() != 32) begin
    fail($sformatf("end path: %0d and %0d of 32 documents timed", end_ing_cycles.size(),
                   end_lex_cycles.size()));
  end else if (ing_worst > ing_max || lex_worst > lex_max) begin
    fail($sformatf("end path: ingress %0d cycles against %0d, lexer %0d against %0d", ing_worst,
                   ing_max, lex_worst, lex_max));
  end else begin
    passed++;
  end
endtask
