// ============================================================================
// shn_entry.vh : tag entry packing and line state
// ============================================================================

// Included inside a module body that has TE_W and the tag entry fields of
// shn_cfg.vh and shn_state.vh in scope.

function automatic [TE_W-1:0] make_entry;
  input [TAG_W-1:0] tag;
  input [LS_W-1:0] state;
  input [WORDS-1:0] owned;
  input dirty;
  reg [TE_W-2:0] body;
  begin
    body = {dirty, state, owned, tag};
    make_entry = {^body, body};
  end
endfunction

function automatic [LS_W-1:0] line_state;
  input [WORDS-1:0] owned;
  input [NUM_CLIENTS-1:0] sharers;
  begin
    if (owned != {WORDS{1'b0}}) begin
      line_state = LS_O;
    end else if (sharers != {NUM_CLIENTS{1'b0}}) begin
      line_state = LS_S;
    end else begin
      line_state = LS_V;
    end
  end
endfunction
