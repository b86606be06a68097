// Page table and memory images shared by the reference model and the bus models
package ev_ref_mem_pkg;
  import ev_tb_pkg::*;

  typedef struct {
    longint unsigned ppn;
    int size;  // 0 4 KiB, 1 2 MiB, 2 1 GiB
    bit read;
    bit write;
    bit page_fault;
    bit access_fault;
  } pte_t;

  typedef struct {
    bit found;
    longint unsigned ppn;
    int size;
    bit read;
    bit write;
    bit page_fault;
    bit access_fault;
  } xlat_t;

  // Translation table, one map per page size, keyed by the VPN bits above the page
  pte_t pt4k[longint unsigned];
  pte_t pt2m[longint unsigned];
  pte_t pt1g[longint unsigned];

  // Memory as the model expects it and as the AXI slave holds it
  byte unsigned model_mem[longint unsigned];
  byte unsigned bus_mem[longint unsigned];

  // Every value a vector store may write to a physical byte, one bit per value
  bit [255:0] expected_writes[longint unsigned];

  // The same for the stores accepted before the last reset, kept only to name them in errors
  bit [255:0] writes_before_reset[longint unsigned];

  // Bytes that an unordered indexed store wrote with more than one value; any of them may stand
  // until a later store writes the byte again
  byte unsigned undecided[longint unsigned][$];

  // Elements of one unordered indexed store on one address: one of them stands whole, so the
  // bytes of their span are checked together. Candidate c holds byte k of the span at
  // choice_values[id][c * span + k].
  longint unsigned choice_pas[int][$];
  byte unsigned choice_values[int][$];
  int choice_of[longint unsigned];
  int next_choice = 0;

  // Bytes of a scalar store that no vector store written after it has written again; an AXI
  // write that changes one is an older store arriving late
  byte unsigned scalar_guard[longint unsigned];

  // Bytes whose latest store in program order took its value from a register byte that is
  // undefined (after a reset), so a load of one gives an undefined register byte as well
  bit unknown_bytes[longint unsigned];

  function automatic void clear_all();
    pt4k.delete();
    pt2m.delete();
    pt1g.delete();
    model_mem.delete();
    bus_mem.delete();
    expected_writes.delete();
    writes_before_reset.delete();
    undecided.delete();
    choice_pas.delete();
    choice_values.delete();
    choice_of.delete();
    scalar_guard.delete();
    unknown_bytes.delete();
  endfunction

  // A reset ends every store in flight, so the model takes over what reached the bus and only
  // stores accepted after it may write
  function automatic void memory_after_reset();
    foreach (expected_writes[pa])
      writes_before_reset[pa] = expected_writes[pa] |
          (writes_before_reset.exists(pa) ? writes_before_reset[pa] : '0);
    expected_writes.delete();
    model_mem.delete();
    foreach (bus_mem[pa]) model_mem[pa] = bus_mem[pa];
    unknown_bytes.delete();
    undecided.delete();
    choice_pas.delete();
    choice_values.delete();
    choice_of.delete();
  endfunction

  // Untouched memory reads as a hash of its address
  function automatic byte unsigned init_byte(longint unsigned pa); /*verilator no_inline_task*/
    longint unsigned h = pa * 64'h9E37_79B9_7F4A_7C15;
    h ^= h >> 29;
    h *= 64'hBF58_476D_1CE4_E5B9;
    h ^= h >> 32;
    return h[7:0];
  endfunction

  function automatic byte unsigned model_read(longint unsigned pa);
    if (model_mem.exists(pa)) return model_mem[pa];
    return init_byte(pa);
  endfunction

  function automatic byte unsigned bus_read(longint unsigned pa);
    if (bus_mem.exists(pa)) return bus_mem[pa];
    return init_byte(pa);
  endfunction

  // A byte that both images hold, for test setup
  function automatic void preload(longint unsigned pa, byte unsigned value);
    model_mem[pa] = value;
    bus_mem[pa] = value;
  endfunction

  // A later write to any byte of a choice ends it; the other bytes keep their own lists
  function automatic void drop_choice(int id);
    foreach (choice_pas[id][k]) choice_of.delete(choice_pas[id][k]);
    choice_pas.delete(id);
    choice_values.delete(id);
  endfunction

  function automatic void add_choice(longint unsigned pas[$], byte unsigned values[$]);
    foreach (pas[k]) if (choice_of.exists(pas[k])) drop_choice(choice_of[pas[k]]);
    choice_pas[next_choice] = pas;
    choice_values[next_choice] = values;
    foreach (pas[k]) choice_of[pas[k]] = next_choice;
    next_choice++;
  endfunction

  // A scalar store of the core, performed on both images at once
  function automatic void scalar_write(longint unsigned pa, byte unsigned value);
    preload(pa, value);
    undecided.delete(pa);
    unknown_bytes.delete(pa);
    if (choice_of.exists(pa)) drop_choice(choice_of[pa]);
    scalar_guard[pa] = value;
  endfunction

  function automatic void model_write(longint unsigned pa, byte unsigned value);
    model_mem[pa] = value;
    expected_writes[pa][value] = 1'b1;
    scalar_guard.delete(pa);
    unknown_bytes.delete(pa);
    undecided.delete(pa);
    if (choice_of.exists(pa)) drop_choice(choice_of[pa]);
  endfunction

  // Bus bytes of a choice's span that equal one candidate whole
  function automatic bit choice_whole(int id);
    int span = choice_pas[id].size();
    for (int c = 0; c < choice_values[id].size() / span; c++) begin
      bit match = 1;
      foreach (choice_pas[id][k]) if (bus_read(choice_pas[id][k]) != choice_values[id][c*span+k]) match = 0;
      if (match) return 1;
    end
    return 0;
  endfunction

  // A bus byte that the model allows
  function automatic bit bus_byte_allowed(longint unsigned pa, byte unsigned value);
    if (undecided.exists(pa)) begin
      bit listed = 0;
      foreach (undecided[pa][k]) if (undecided[pa][k] == value) listed = 1;
      if (listed && choice_of.exists(pa)) return choice_whole(choice_of[pa]);
      return listed;
    end
    return value == model_read(pa);
  endfunction

  // Page table set-up
  function automatic void map_4k(longint unsigned va, longint unsigned pa, bit read = 1,
                                 bit write = 1);
    pte_t e;
    e.ppn = pa >> 12;
    e.size = 0;
    e.read = read;
    e.write = write;
    e.page_fault = 0;
    e.access_fault = 0;
    pt4k[(va >> 12) & 64'h7FF_FFFF] = e;
  endfunction

  function automatic void map_2m(longint unsigned va, longint unsigned pa, bit read = 1,
                                 bit write = 1);
    pte_t e;
    e.ppn = pa >> 12;
    e.size = 1;
    e.read = read;
    e.write = write;
    e.page_fault = 0;
    e.access_fault = 0;
    pt2m[(va >> 21) & 64'h3FFFF] = e;
  endfunction

  function automatic void map_1g(longint unsigned va, longint unsigned pa, bit read = 1,
                                 bit write = 1);
    pte_t e;
    e.ppn = pa >> 12;
    e.size = 2;
    e.read = read;
    e.write = write;
    e.page_fault = 0;
    e.access_fault = 0;
    pt1g[(va >> 30) & 64'h1FF] = e;
  endfunction

  function automatic void unmap_4k(longint unsigned va);
    pt4k.delete((va >> 12) & 64'h7FF_FFFF);
  endfunction

  function automatic void set_fault_4k(longint unsigned va, bit page_fault, bit access_fault);
    longint unsigned vpn = (va >> 12) & 64'h7FF_FFFF;
    if (pt4k.exists(vpn)) begin
      pt4k[vpn].page_fault = page_fault;
      pt4k[vpn].access_fault = access_fault;
    end
  endfunction

  // Answer for one VPN and access type, as the MMU gives it
  class ev_table_walk;
    static function xlat_t find(longint unsigned vpn, bit store);
      xlat_t x;
      pte_t e;
      bit hit = 0;
      x = '{default: 0};
      vpn &= 64'h7FF_FFFF;
      if (pt4k.exists(vpn)) begin
        e = pt4k[vpn];
        hit = 1;
      end else if (pt2m.exists(vpn >> 9)) begin
        e = pt2m[vpn>>9];
        hit = 1;
      end else if (pt1g.exists(vpn >> 18)) begin
        e = pt1g[vpn>>18];
        hit = 1;
      end
      if (!hit) begin
        x.page_fault = 1;
        return x;
      end
      x.found = 1;
      x.ppn = e.ppn;
      x.size = e.size;
      // a page that faults for every access shows no permission, so a cached copy faults too
      x.read = e.read && !e.page_fault;
      x.write = e.write && !e.page_fault;
      x.page_fault = e.page_fault || (store ? !e.write : !e.read);
      x.access_fault = e.access_fault && !x.page_fault;
      return x;
    endfunction

    static function longint unsigned translate(longint unsigned va, bit store,
                                               output logic [3:0] cause);
      xlat_t x;
      longint unsigned span;
      cause = 0;
      if (va[63:38] != '0 && va[63:38] != '1) begin
        cause = store ? CAUSE_STORE_PAGE : CAUSE_LOAD_PAGE;
        return 0;
      end
      x = find(va >> 12, store);
      if (x.page_fault) begin
        cause = store ? CAUSE_STORE_PAGE : CAUSE_LOAD_PAGE;
        return 0;
      end
      if (x.access_fault) begin
        cause = store ? CAUSE_STORE_ACCESS : CAUSE_LOAD_ACCESS;
        return 0;
      end
      span = (x.size == 2) ? 64'h4000_0000 : (x.size == 1) ? 64'h20_0000 : 64'h1000;
      return ((x.ppn << 12) & ~(span - 1)) | (va & (span - 1));
    endfunction
  endclass

  function automatic xlat_t lookup(longint unsigned vpn, bit store);
    return ev_table_walk::find(vpn, store);
  endfunction

  function automatic longint unsigned page_bytes(int size); /*verilator no_inline_task*/
    return (size == 2) ? 64'h4000_0000 : (size == 1) ? 64'h20_0000 : 64'h1000;
  endfunction

  // Translate one byte; cause 0 means no fault
  function automatic longint unsigned translate(longint unsigned va, bit store,
                                                output logic [3:0] cause);
    return ev_table_walk::translate(va, store, cause);
  endfunction

endpackage
