// Committed-instruction trace of one program, with the code stores made visible by FENCE.I.
class wh_ref_trace;

  typedef struct packed {
    int unsigned index;  // trace index of the FENCE.I
    logic [XLEN-1:0] addr;
    logic [31:0] bits;  // a compressed instruction in the low half
  } store_t;

  logic [VA_W-1:0] pc[$];
  logic [31:0] bits[$];
  store_t stores[$];
  string name;

  function int size();
    return pc.size();
  endfunction

  // Reads NAME.trace. Lines are "I pc bits" for an instruction and
  // "W address bits" for a code store that takes effect at the FENCE.I
  // just before it.
  function bit load(string path);
    int fd;
    string line;
    logic [63:0] address;
    logic [31:0] value;
    store_t store;

    name = path;
    pc.delete();
    bits.delete();
    stores.delete();
    fd = $fopen(path, "r");
    if (fd == 0) return 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      if (line.len() < 5) continue;
      if ($sscanf(line.substr(2, line.len() - 1), "%h %h", address, value) != 2) begin
        $fclose(fd);
        return 0;
      end
      if (line[0] == "I") begin
        pc.push_back(address[VA_W-1:0]);
        bits.push_back(value);
      end else if (line[0] == "W") begin
        store.index = pc.size() - 1;
        store.addr  = address;
        store.bits  = value;
        stores.push_back(store);
      end
    end
    $fclose(fd);
    return 1;
  endfunction

  // Stores that take effect at the FENCE.I at trace index.
  function void stores_at(int unsigned index, ref store_t list[$]);
    list.delete();
    foreach (stores[i]) if (stores[i].index == index) list.push_back(stores[i]);
  endfunction

  // Reads NAME.info: image base address, size in bytes and entry point.
  static function bit load_info(string path, output logic [XLEN-1:0] base,
                                output logic [XLEN-1:0] bytes, output logic [XLEN-1:0] entry);
    int fd;
    int found;
    string key;
    logic [63:0] value;
    string line;

    base = '0;
    bytes = '0;
    entry = '0;
    found = 0;
    fd = $fopen(path, "r");
    if (fd == 0) return 0;
    while ($fgets(
        line, fd
    ) > 0) begin
      if ($sscanf(line, "%s %h", key, value) != 2) continue;
      if (key == "base") begin
        base = value;
        found++;
      end else if (key == "bytes") begin
        bytes = value;
        found++;
      end else if (key == "entry") begin
        entry = value;
        found++;
      end
    end
    $fclose(fd);
    return found == 3;
  endfunction

endclass
