package dzh_crc_model_pkg;

  // reflected ethernet crc-32, one byte per table lookup
  logic [31:0] crc_table[256];
  bit          table_built = 0;

  function automatic void build_table();
    for (int i = 0; i < 256; i++) begin
      logic [31:0] c = 32'(i);
      for (int b = 0; b < 8; b++) c = c[0] ? (c >> 1) ^ 32'hEDB8_8320 : (c >> 1);
      crc_table[i] = c;
    end
    table_built = 1;
  endfunction

  // fcs of the first length bytes, or of every byte when length is negative
  function automatic logic [31:0] crc32(input byte unsigned bytes[$], input int length = -1);
    logic [31:0] c = '1;
    int n = (length < 0) ? bytes.size() : length;
    if (!table_built) build_table();
    for (int i = 0; i < n; i++) c = (c >> 8) ^ crc_table[(c[7:0]^bytes[i])&8'hFF];
    return ~c;
  endfunction

  function automatic bit fcs_valid(input byte unsigned bytes[$]);
    logic [31:0] c;
    int n = bytes.size();
    if (n < 4) return 0;
    c = crc32(bytes, n - 4);
    return bytes[n-4] == c[7:0] && bytes[n-3] == c[15:8] && bytes[n-2] == c[23:16] &&
        bytes[n-1] == c[31:24];
  endfunction

endpackage
