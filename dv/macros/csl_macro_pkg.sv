// Random start contents for the RAM macro models
package csl_macro_pkg;

  localparam longint unsigned DEFAULT_SEED = 64'd1;
  localparam longint unsigned STEP = 64'h9e37_79b9_7f4a_7c15;

  // splitmix64 output mix
  function automatic longint unsigned mix(longint unsigned value);
    value = (value ^ (value >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    value = (value ^ (value >> 27)) * 64'h94d0_49bb_1331_11eb;
    return value ^ (value >> 31);
  endfunction

  // Every instance gets its own stream: the seed plusarg mixed with the
  // instance path, so two tiles of one RAM never start alike.
  function automatic longint unsigned start_state(string path);
    longint unsigned seed;
    longint unsigned hash = 64'hcbf2_9ce4_8422_2325;
    if (!$value$plusargs("csl_ram_seed=%d", seed)) seed = DEFAULT_SEED;
    for (int index = 0; index < path.len(); index++) begin
      hash = (hash ^ longint'(path.getc(index))) * 64'h0000_0100_0000_01b3;
    end
    return hash ^ mix(seed);
  endfunction

endpackage
