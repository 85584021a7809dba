// Ingress and lexer properties for the lexer unit test
dv/formal/gx_ing_props_sva.sv
dv/formal/gx_lex_props_sva.sv
