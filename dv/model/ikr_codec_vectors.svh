// Flit codec against the independent vector file

class ikr_codec_vectors;
  localparam int unsigned HeadBits = 8 * FlitCrcOffset;

  int clean_count;
  int corrected_count;
  int uncorrectable_count;
  int error_count;

  function void fail(int line_number, string what);
    error_count++;
    if (error_count <= 10) $display("codec vectors: line %0d: %s", line_number, what);
  endfunction

  function void check_clean(int line_number, bit [HeadBits-1:0] head, bit [63:0] crc,
                            bit [8*FlitFecBytes-1:0] fec);
    ikr_flit_t flit;
    ikr_codeword_status_e status[FecCodewords];
    for (int i = 0; i < FlitBytes; i++) flit[i] = 8'd0;
    for (int i = 0; i < FlitCrcOffset; i++) flit[i] = head[HeadBits-1-8*i-:8];
    ikr_flit_codec::encode(flit, 1'b1);
    if (ikr_flit_codec::stored_crc(flit) != crc)
      fail(line_number, $sformatf("CRC %016h, expected %016h", ikr_flit_codec::stored_crc(flit), crc
           ));
    for (int i = 0; i < FlitFecBytes; i++)
    if (flit[FlitFecOffset+i] != fec[8*FlitFecBytes-1-8*i-:8])
      fail(line_number, $sformatf(
           "FEC byte %0d is %02h, expected %02h",
           FlitFecOffset + i,
           flit[FlitFecOffset+i],
           fec[8*FlitFecBytes-1-8*i-:8]
           ));
    if (!ikr_flit_codec::decode(flit, 1'b1, status)) fail(line_number, "clean flit fails its CRC");
    clean_count++;
  endfunction

  function void check_decode(int line_number, bit [FlitWidth-1:0] received,
                             bit [FlitWidth-1:0] decoded, string status_text, int crc_ok);
    ikr_flit_t flit;
    ikr_codeword_status_e status[FecCodewords];
    bit good;
    for (int i = 0; i < FlitBytes; i++) flit[i] = received[FlitWidth-1-8*i-:8];
    good = ikr_flit_codec::decode(flit, 1'b1, status);
    if (int'(good) != crc_ok)
      fail(line_number, $sformatf("CRC verdict %0d, expected %0d", good, crc_ok));
    for (int i = 0; i < FlitBytes; i++)
    if (flit[i] != decoded[FlitWidth-1-8*i-:8])
      fail(line_number, $sformatf(
           "decoded byte %0d is %02h, expected %02h", i, flit[i], decoded[FlitWidth-1-8*i-:8]));
    for (int codeword = 0; codeword < FecCodewords; codeword++)
    if (int'(status[codeword]) != int'(status_text[codeword]) - int'("0"))
      fail(line_number, $sformatf(
           "codeword %0d status %0d, expected %s", codeword, status[codeword], status_text));
    if (crc_ok != 0) corrected_count++;
    else uncorrectable_count++;
  endfunction

  // Returns the number of mismatches; a missing or empty file counts as one
  function int run(string path);
    int file;
    int line_number;
    string line;
    bit [HeadBits-1:0] head;
    bit [63:0] crc;
    bit [8*FlitFecBytes-1:0] fec;
    bit [FlitWidth-1:0] received;
    bit [FlitWidth-1:0] decoded;
    string status_text;
    int crc_ok;

    file = $fopen(path, "r");
    if (file == 0) begin
      fail(0, {"cannot open ", path});
      return error_count;
    end
    while ($fgets(
        line, file
    ) > 0) begin
      line_number++;
      if (line.len() < 2 || line[0] == "#") continue;
      if (line[0] == "E") begin
        if ($sscanf(line, "E %h %h %h", head, crc, fec) != 3) fail(line_number, "bad E line");
        else check_clean(line_number, head, crc, fec);
      end else if (line[0] == "D") begin
        if ($sscanf(line, "D %h %h %s %d", received, decoded, status_text, crc_ok) != 4)
          fail(line_number, "bad D line");
        else check_decode(line_number, received, decoded, status_text, crc_ok);
      end else fail(line_number, "unknown record");
    end
    $fclose(file);
    if (clean_count == 0 || corrected_count == 0 || uncorrectable_count == 0)
      fail(line_number, "file lacks clean, corrected or uncorrectable vectors");
    $display("codec vectors: %0d clean, %0d corrected, %0d uncorrectable, %0d mismatches",
             clean_count, corrected_count, uncorrectable_count, error_count);
    return error_count;
  endfunction
endclass
