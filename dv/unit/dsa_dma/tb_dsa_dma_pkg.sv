package tb_dsa_dma_pkg;

  // splitmix64 finalizer
  function automatic logic [63:0] mix64(logic [63:0] seed);
    logic [63:0] z;
    z = seed + 64'h9e37_79b9_7f4a_7c15;
    z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
    return z ^ (z >> 31);
  endfunction

  // memory contents, a function of the address
  function automatic logic [7:0] memory_byte(longint unsigned addr);
    logic [63:0] word = mix64(64'(addr >> 3));
    return word[8*(addr%8)+:8];
  endfunction

  // sigma bytes of a write, a function of the write's tag and the byte's place
  function automatic logic [7:0] sigma_byte(int unsigned tag, int unsigned index);
    logic [63:0] word = mix64({32'(tag), 32'(index >> 3)} ^ 64'h5157_0000_0000_0000);
    return word[8*(index%8)+:8];
  endfunction

endpackage
