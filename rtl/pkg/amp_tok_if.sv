// amp_tok_if: token stream (valid/ready), up to N_TOK tokens per beat in slots 0..count-1.
// eob: a block ends after this beat's tokens (set by the token buffer only).
// cred: the beat's block requested a table of the builder and holds a table credit until its
// release (table builder page, "Table credit"); set by the token buffer only.
// last: the segment ends after this beat's tokens (a beat may carry count 0 with last).
interface amp_tok_if
  import amp_pkg::*;
#(
  parameter int unsigned N_TOK = 8
) (
  input logic clk_i
);
  localparam int unsigned CNT_W = $clog2(N_TOK + 1);

  logic               valid;
  logic               ready;
  token_t [N_TOK-1:0] tok;
  logic   [CNT_W-1:0] count;
  logic               eob;
  logic               cred;
  logic               last;

  modport src(
      output valid,
      input ready,
      output tok,
      output count,
      output eob,
      output cred,
      output last
  );
  modport dst(input valid, output ready, input tok, input count, input eob, input cred, input last);
  modport mon(input valid, input ready, input tok, input count, input eob, input cred, input last);
endinterface : amp_tok_if
