// Sparse memory of 64-byte lines and the map of regions the host hands out

class tb_sparse_mem;
  bit [511:0] lines[longint unsigned];
  bit [31:0] salt;

  function new(bit [31:0] salt);
    this.salt = salt;
  endfunction

  // Lines never written read as a fixed pattern, so stray data is recognizable
  function bit [511:0] read_line(longint unsigned addr);
    longint unsigned key = addr >> 6;
    bit [511:0] v;
    if (lines.exists(key)) return lines[key];
    for (int i = 0; i < 16; i++) v[32*i+:32] = mix32({salt, key[27:0], i[3:0]});
    return v;
  endfunction

  function void write_line(longint unsigned addr, bit [511:0] data, bit [63:0] strb);
    longint unsigned key = addr >> 6;
    bit [511:0] v = read_line(addr);
    for (int i = 0; i < 64; i++) if (strb[i]) v[8*i+:8] = data[8*i+:8];
    lines[key] = v;
  endfunction

  function byte unsigned read_byte(longint unsigned addr);
    bit [511:0] v = read_line(addr);
    return v[8*addr[5:0]+:8];
  endfunction

  function void write_byte(longint unsigned addr, byte unsigned b);
    bit [511:0] d;
    bit [63:0] s;
    d[8*addr[5:0]+:8] = b;
    s[addr[5:0]] = 1'b1;
    write_line(addr, d, s);
  endfunction

  function void read_bytes(longint unsigned addr, int unsigned n, ref byte unsigned out[]);
    out = new[n];
    for (int unsigned i = 0; i < n; i++) out[i] = read_byte(addr + i);
  endfunction

  function void write_bytes(longint unsigned addr, const ref byte unsigned data[],
                            input int unsigned from = 0, input int unsigned n = 0);
    if (n == 0) n = data.size() - from;
    for (int unsigned i = 0; i < n; i++) write_byte(addr + i, data[from+i]);
  endfunction

  function bit [63:0] read_qword(longint unsigned addr);
    bit [63:0] q;
    for (int i = 0; i < 8; i++) q[8*i+:8] = read_byte(addr + i);
    return q;
  endfunction

  function void write_qword(longint unsigned addr, bit [63:0] q);
    for (int i = 0; i < 8; i++) write_byte(addr + i, q[8*i+:8]);
  endfunction

  function void forget(longint unsigned addr, longint unsigned n);
    for (longint unsigned a = addr & ~64'h3F; a < addr + n; a += 64) lines.delete(a >> 6);
  endfunction
endclass

typedef enum int {
  RegionSq,
  RegionCq,
  RegionPrpList,
  RegionDataOut,
  RegionDataIn,
  RegionMsix
} tb_region_kind_e;

class tb_region;
  int id;
  tb_region_kind_e kind;
  longint unsigned base;
  longint unsigned size;
  int owner;
  int index;
  int fn;
endclass

// Regions indexed by 4 KiB page, so each access looks at a handful of entries
class tb_region_map;
  tb_region by_id[int];
  int by_page[longint unsigned][$];
  int next_id = 1;

  function int add(tb_region_kind_e kind, longint unsigned base, longint unsigned size,
                   int owner = 0, int index = 0, int fn = 0);
    tb_region r = new();
    r.id = next_id++;
    r.fn = fn;
    r.kind = kind;
    r.base = base;
    r.size = size;
    r.owner = owner;
    r.index = index;
    by_id[r.id] = r;
    for (longint unsigned p = base >> 12; p <= (base + size - 1) >> 12; p++) by_page[p].push_back(r.id);
    return r.id;
  endfunction

  function void remove(int id);
    tb_region r;
    if (!by_id.exists(id)) return;
    r = by_id[id];
    for (longint unsigned p = r.base >> 12; p <= (r.base + r.size - 1) >> 12; p++) begin
      for (int i = 0; i < by_page[p].size(); i++) begin
        if (by_page[p][i] == id) begin
          by_page[p].delete(i);
          break;
        end
      end
      if (by_page[p].size() == 0) by_page.delete(p);
    end
    by_id.delete(id);
  endfunction

  function void clear();
    by_id.delete();
    by_page.delete();
  endfunction

  static function bit readable(tb_region_kind_e k);
    return k == RegionSq || k == RegionPrpList || k == RegionDataOut;
  endfunction

  static function bit writable(tb_region_kind_e k);
    return k == RegionCq || k == RegionDataIn || k == RegionMsix;
  endfunction

  // Region of the given direction that holds addr, or null
  function tb_region find(longint unsigned addr, bit write);
    longint unsigned p = addr >> 12;
    if (!by_page.exists(p)) return null;
    for (int i = 0; i < by_page[p].size(); i++) begin
      tb_region r = by_id[by_page[p][i]];
      if (addr >= r.base && addr < r.base + r.size &&
          (write ? writable(r.kind) : readable(r.kind)))
        return r;
    end
    return null;
  endfunction

  // Function of the queue, message or command buffer at addr, -1 outside every region
  function int addr_fn(longint unsigned addr, bit write);
    tb_region r = find(addr, write);
    return r == null ? -1 : r.fn;
  endfunction

  // A read beat may cover a whole line, so reads are checked per line: the
  // first requested byte must be inside a region and every line must meet one.
  function bit read_ok(longint unsigned addr, longint unsigned nbytes);
    if (find(addr, 0) == null) return 0;
    for (longint unsigned a = addr & ~64'h3F; a < addr + nbytes; a += 64) begin
      bit hit = 0;
      longint unsigned p = a >> 12;
      if (by_page.exists(p)) begin
        for (int i = 0; i < by_page[p].size(); i++) begin
          tb_region r = by_id[by_page[p][i]];
          if (readable(r.kind) && r.base < a + 64 && a < r.base + r.size) hit = 1;
        end
      end
      if (!hit) return 0;
    end
    return 1;
  endfunction

  function bit payload_line(longint unsigned line_addr);
    longint unsigned p = line_addr >> 12;
    if (!by_page.exists(p)) return 0;
    for (int i = 0; i < by_page[p].size(); i++) begin
      tb_region r = by_id[by_page[p][i]];
      if (r.kind == RegionDataOut && r.base < line_addr + 64 && line_addr < r.base + r.size) return 1;
    end
    return 0;
  endfunction

  function bit write_ok(longint unsigned line_addr, bit [63:0] strb);
    for (int i = 0; i < 64; i++) begin
      if (strb[i] && find(line_addr + i, 1) == null) return 0;
    end
    return 1;
  endfunction
endclass
