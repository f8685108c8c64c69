// ============================================================================
// shn_age.vh : oldest pick over a tracker age matrix
// ============================================================================

// Included inside a module body that has NT in scope. Row i of the flat
// matrix holds the entries older than entry i.

function automatic [NT-1:0] shn_age_oldest;
  input [NT-1:0] cand;
  input [NT*NT-1:0] older;
  integer e;
  begin
    for (e = 0; e < NT; e = e + 1) begin
      shn_age_oldest[e] = cand[e] && ((cand & older[e*NT+:NT]) == {NT{1'b0}});
    end
  end
endfunction
