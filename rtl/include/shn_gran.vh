// ============================================================================
// shn_gran.vh : word, byte and granule mask conversions
// ============================================================================

// Included inside a module body that has WORDS, LINE_BYTES and GRANULES in
// scope. A granule is the 64-bit ECC unit of two words.

function automatic [LINE_BYTES-1:0] word_bytes;
  input [WORDS-1:0] words;
  integer w;
  begin
    for (w = 0; w < WORDS; w = w + 1) begin
      word_bytes[w*4+:4] = {4{words[w]}};
    end
  end
endfunction

// granules with any word set
function automatic [GRANULES-1:0] word_gran;
  input [WORDS-1:0] words;
  integer g;
  begin
    for (g = 0; g < GRANULES; g = g + 1) begin
      word_gran[g] = words[2*g] | words[2*g+1];
    end
  end
endfunction

// granules with both words set
function automatic [GRANULES-1:0] pair_gran;
  input [WORDS-1:0] words;
  integer g;
  begin
    for (g = 0; g < GRANULES; g = g + 1) begin
      pair_gran[g] = words[2*g] & words[2*g+1];
    end
  end
endfunction

// granules with every byte set
function automatic [GRANULES-1:0] full_gran;
  input [LINE_BYTES-1:0] bytes;
  integer g;
  begin
    for (g = 0; g < GRANULES; g = g + 1) begin
      full_gran[g] = &bytes[8*g+:8];
    end
  end
endfunction
