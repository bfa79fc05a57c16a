// Sparse physical memory of 64-byte lines. Unwritten bytes read as zero.
class wh_tb_memory;
  typedef bit [PA_W-LINE_OFF_W-1:0] line_index_t;

  bit [LINE_BYTES*8-1:0] lines[line_index_t];

  function bit [LINE_BYTES*8-1:0] read_line(bit [PA_W-1:0] address);
    line_index_t index = address[PA_W-1:LINE_OFF_W];
    if (lines.exists(index)) return lines[index];
    return '0;
  endfunction

  function bit [AXI_DATA_W-1:0] read_beat(bit [PA_W-1:0] address, int unsigned beat);
    bit [LINE_BYTES*8-1:0] line = read_line(address);
    return line[beat*AXI_DATA_W+:AXI_DATA_W];
  endfunction

  function bit [7:0] read_byte(bit [PA_W-1:0] address);
    bit [LINE_BYTES*8-1:0] line = read_line(address);
    return line[address[LINE_OFF_W-1:0]*8+:8];
  endfunction

  function void write_byte(bit [PA_W-1:0] address, bit [7:0] value);
    line_index_t index = address[PA_W-1:LINE_OFF_W];
    bit [LINE_BYTES*8-1:0] line = read_line(address);
    line[address[LINE_OFF_W-1:0]*8+:8] = value;
    lines[index] = line;
  endfunction

  function bit [15:0] read_parcel(bit [PA_W-1:0] address);
    return {read_byte(address + 1), read_byte(address)};
  endfunction

  function void write_parcel(bit [PA_W-1:0] address, bit [15:0] value);
    write_byte(address, value[7:0]);
    write_byte(address + 1, value[15:8]);
  endfunction

  // Reads a $readmemh image of little-endian words of up to 64 bytes. The
  // first word lies at base, and "@index" lines move on in words, as
  // $readmemh does for an array of such words.
  function bit load_hex(string path, bit [63:0] base);
    int fd;
    string token;
    bit [63:0] word_address;
    bit [LINE_BYTES*8-1:0] value;
    bit [63:0] byte_address;
    int unsigned width;
    bit loaded;
    fd = $fopen(path, "r");
    if (fd == 0) return 0;
    word_address = 0;
    loaded = 0;
    while ($fscanf(
        fd, "%s", token
    ) == 1) begin
      if (token.len() == 0) continue;
      if (token[0] == "@") begin
        void'($sscanf(token.substr(1, token.len() - 1), "%h", word_address));
      end else begin
        width = (token.len() + 1) / 2;
        value = '0;
        void'($sscanf(token, "%h", value));
        byte_address = base + word_address * width;
        for (int unsigned i = 0; i < width; i++) begin
          write_byte(PA_W'(byte_address + i), value[i*8+:8]);
        end
        word_address++;
        loaded = 1;
      end
    end
    $fclose(fd);
    return loaded;
  endfunction

  // Base address from the image's info file ("base HEX"), zero without one.
  static function bit [63:0] image_base(string path);
    int fd;
    string key;
    bit [63:0] value;
    bit [63:0] base = 0;
    fd = $fopen(path, "r");
    if (fd == 0) return 0;
    while ($fscanf(
        fd, "%s %h", key, value
    ) == 2) begin
      if (key == "base") base = value;
    end
    $fclose(fd);
    return base;
  endfunction
endclass
