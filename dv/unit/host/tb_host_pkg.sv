// =============================================================================
// tb_host_pkg.sv : flash contents and error map of the host bench
// =============================================================================

package tb_host_pkg;
  import cbr_pkg::*;

  typedef enum int {
    ERR_NONE   = 0,
    ERR_SINGLE = 1,
    ERR_DOUBLE = 2
  } err_e;

  // per physical line: program count and injected error
  int unsigned version[int unsigned];
  err_e error_map[int unsigned];

  function automatic int unsigned line_key(int unsigned bank, int unsigned psect,
                                           int unsigned line);
    return (bank << 20) | (psect << 9) | line;
  endfunction

  function automatic int unsigned mix(int unsigned value);
    value = value ^ (value >> 16);
    value = value * 32'h7feb352d;
    value = value ^ (value >> 15);
    value = value * 32'h846ca68b;
    value = value ^ (value >> 16);
    return value;
  endfunction

  function automatic int unsigned version_of(int unsigned key);
    return version.exists(key) ? version[key] : 0;
  endfunction

  function automatic err_e error_of(int unsigned key);
    return error_map.exists(key) ? error_map[key] : ERR_NONE;
  endfunction

  // stored line, a function of the physical address and its program count
  function automatic line_t content(int unsigned bank, int unsigned psect, int unsigned line);
    int unsigned key;
    line_t       value;
    key = line_key(bank, psect, line);
    for (int word = 0; word < 4; word++) begin
      value[word*32+:32] = mix(key * 4 + word + 32'h9e3779b9 * (version_of(key) + 1));
    end
    return value;
  endfunction

  function automatic logic [SYND_W-1:0] syndrome_of(int unsigned key);
    return SYND_W'(mix(key ^ 32'h5bd1e995) | 1);
  endfunction

  // The port needs no mode knowledge, so the stub gives every corrected
  // line 1 or 2 bits and every uncorrectable line an S3, as a BCH pair would.
  function automatic logic [CORR_BITS_W-1:0] bits_of(int unsigned key);
    return CORR_BITS_W'(1 + (mix(key ^ 32'h2545f491) & 1));
  endfunction

  function automatic logic [SYND_W-1:0] s3_of(int unsigned key);
    return SYND_W'(mix(key ^ 32'h68e31da4));
  endfunction

  function automatic void program_line(int unsigned bank, int unsigned psect, int unsigned line);
    int unsigned key;
    key = line_key(bank, psect, line);
    version[key] = version_of(key) + 1;
  endfunction

  function automatic void clear_contents();
    version.delete();
    error_map.delete();
  endfunction

endpackage
