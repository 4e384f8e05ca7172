// wh_tb_rand_vm: random Sv39 page tables for the random stream in S- or U-mode
// (privileged architecture, Sv39). Two address spaces (two roots, two random ASIDs)
// share an identity mapping of the bench's memory (VA = PA, so trap handlers, the
// prologue and PC-relative code work unchanged) and differ in an alias window:
// - identity: RAM 0x8000_0000..0x805F_FFFF as one 1 GiB page or, per 2 MiB chunk, a
//   2 MiB page or 512 4 KiB pages (read, write, execute); the I/O pages of the
//   finisher, the CLINT, the acknowledge device and the scratch registers as 2 MiB or
//   4 KiB pages (read, write). For a U-mode stream the leaves carry U except the first
//   4 KiB page (the trap handlers and the prologue), so that chunk uses 4 KiB pages.
//   The global bit is drawn once for all identity leaves.
// - alias window (a random 2 MiB-aligned VA, low or high half, global bit clear):
//   page 0 and page 1 map the two 4 KiB pages of the data region (swapped between the
//   two address spaces), page 2 the first data page read-only, page 3 is invalid,
//   page 4 the first data page with the U bit inverted.
// Every leaf has A clear with 20% and (if writable) D clear with 20%, so the hardware
// sets them. plan() decides everything (the generator needs satp values and PTE
// addresses); build() writes the tables into memory.
class wh_tb_rand_vm;
  localparam bit [63:0] RAM_BASE = 64'h8000_0000;
  localparam int unsigned RAM_CHUNKS = 3;
  localparam int unsigned ALIAS_PAGES = 5;
  localparam int PTE_V = 0;
  localparam int PTE_R = 1;
  localparam int PTE_W = 2;
  localparam int PTE_X = 3;
  localparam int PTE_U = 4;
  localparam int PTE_G = 5;
  localparam int PTE_A = 6;
  localparam int PTE_D = 7;

  bit               user;
  bit               global_id;     // G of the identity leaves
  int               ram_level;     // 2: one 1 GiB page; 1 or 0: per chunk (see chunk_level)
  int               chunk_level[RAM_CHUNKS];
  int               io_level[4];
  bit [15:0]        asid[2];
  bit [63:0]        root[2];
  bit [63:0]        satp[2];
  bit [63:0]        alias_va;
  bit [63:0]        alias_pte[2][ALIAS_PAGES];  // PTE addresses of the alias pages
  int unsigned      n_leaves[3];   // leaves by level (0: 4 KiB)
  int unsigned      n_ad_clear;
  protected bit [63:0] next_table;
  protected bit [63:0] ent_addr[$];
  protected bit [63:0] ent_val[$];

  protected function bit [63:0] alloc();
    bit [63:0] t;
    t = next_table;
    next_table += 64'h1000;
    return t;
  endfunction

  protected function void set(bit [63:0] table_pa, int unsigned idx, bit [63:0] v);
    ent_addr.push_back(table_pa + 64'(idx) * 8);
    ent_val.push_back(v);
  endfunction

  protected static function bit [63:0] ptr(bit [63:0] table_pa);
    bit [63:0] p;
    p = '0;
    p[53:10] = table_pa[55:12];
    p[PTE_V] = 1'b1;
    return p;
  endfunction

  protected function bit [63:0] leaf(bit [63:0] pa, int level, bit r, bit w, bit x, bit u, bit g);
    bit [63:0] p;
    p = '0;
    p[53:10] = pa[55:12];
    p[PTE_V] = 1'b1;
    p[PTE_R] = r;
    p[PTE_W] = w;
    p[PTE_X] = x;
    p[PTE_U] = u;
    p[PTE_G] = g;
    p[PTE_A] = $urandom_range(99, 0) >= 20;
    p[PTE_D] = w && $urandom_range(99, 0) >= 20;
    if (!p[PTE_A] || (w && !p[PTE_D])) n_ad_clear++;
    n_leaves[level]++;
    return p;
  endfunction

  // Identity mapping of the 2 MiB chunk at pa under the level-1 table l1, at index
  // idx: a 2 MiB page, or 512 4 KiB pages (first_s: the first page without U).
  protected function void map_chunk(bit [63:0] l1, int unsigned idx, bit [63:0] pa, int level,
                                    bit x, bit first_s);
    bit [63:0] l0;
    if (level == 1) begin
      set(l1, idx, leaf(pa, 1, 1'b1, 1'b1, x, user, global_id));
      return;
    end
    l0 = alloc();
    set(l1, idx, ptr(l0));
    for (int unsigned i = 0; i < 512; i++) begin
      set(l0, i, leaf(pa + 64'(i) * 4096, 0, 1'b1, 1'b1, x, user && !(first_s && i == 0), global_id
          ));
    end
  endfunction

  // Decides the mapping. user: leaves for a U-mode stream.
  function void plan(bit user_arg, bit [63:0] pt_base, bit [63:0] data_base);
    bit [63:0] l1_ram;
    bit [63:0] l1_io;
    bit [63:0] l1_a;
    bit [63:0] l0_a;
    bit [8:0]  vpn2;
    bit [8:0]  vpn1;
    bit [8:0]  vpn0;
    bit [63:0] io_chunk[4];
    user = user_arg;
    next_table = pt_base;
    ent_addr.delete();
    ent_val.delete();
    foreach (n_leaves[i]) n_leaves[i] = 0;
    n_ad_clear = 0;
    global_id = 1'($urandom_range(1, 0));
    ram_level = user ? int'($urandom_range(1, 0)) : int'($urandom_range(2, 0));
    foreach (chunk_level[i]) chunk_level[i] = ram_level == 0 ? 0 : int'($urandom_range(1, 0));
    if (user) chunk_level[0] = 0;
    io_chunk = '{64'h0000_0000, 64'h0200_0000, 64'h0300_0000, 64'h2000_0000};
    foreach (io_level[i]) io_level[i] = int'($urandom_range(1, 0));
    asid[0] = 16'($urandom());
    do asid[1] = 16'($urandom()); while (asid[1] == asid[0]);
    vpn2 = 9'($urandom_range(511, 4));
    vpn1 = 9'($urandom());
    vpn0 = 9'($urandom_range(512 - ALIAS_PAGES, 0));
    alias_va = {{25{vpn2[8]}}, vpn2, vpn1, vpn0, 12'd0};
    root[0] = alloc();
    root[1] = alloc();
    // Identity RAM, shared by both roots
    if (ram_level == 2) begin
      for (int t = 0; t < 2; t++) begin
        set(root[t], 2, leaf(RAM_BASE, 2, 1'b1, 1'b1, 1'b1, user, global_id));
      end
    end else begin
      l1_ram = alloc();
      for (int t = 0; t < 2; t++) set(root[t], 2, ptr(l1_ram));
      for (int c = 0; c < int'(RAM_CHUNKS); c++) begin
        map_chunk(l1_ram, 32'(c), RAM_BASE + 64'(c) * 64'h20_0000, chunk_level[c], 1'b1, c == 0);
      end
    end
    // Identity I/O pages
    l1_io = alloc();
    for (int t = 0; t < 2; t++) set(root[t], 0, ptr(l1_io));
    foreach (io_chunk[i])
    map_chunk(l1_io, 32'(io_chunk[i] >> 21), io_chunk[i], io_level[i], 1'b0, 1'b0);
    // Alias windows
    for (int t = 0; t < 2; t++) begin
      l1_a = alloc();
      l0_a = alloc();
      set(root[t], 32'(vpn2), ptr(l1_a));
      set(l1_a, 32'(vpn1), ptr(l0_a));
      set(l0_a, 32'(vpn0), leaf(
          data_base + (t == 0 ? 64'h0 : 64'h1000), 0, 1'b1, 1'b1, 1'b0, user, 1'b0));
      set(l0_a, 32'(vpn0) + 1, leaf(
          data_base + (t == 0 ? 64'h1000 : 64'h0), 0, 1'b1, 1'b1, 1'b0, user, 1'b0));
      set(l0_a, 32'(vpn0) + 2, leaf(data_base, 0, 1'b1, 1'b0, 1'b0, user, 1'b0));
      set(l0_a, 32'(vpn0) + 3, 64'd0);
      set(l0_a, 32'(vpn0) + 4, leaf(data_base, 0, 1'b1, 1'b1, 1'b0, !user, 1'b0));
      for (int k = 0; k < int'(ALIAS_PAGES); k++) alias_pte[t][k] = l0_a + 64'(vpn0 + k) * 8;
      satp[t] = {4'd8, asid[t], 44'(root[t] >> 12)};
    end
  endfunction

  function void build(wh_tb_mem mem);
    foreach (ent_addr[i]) mem.write(ent_addr[i], ent_val[i], 8);
  endfunction

  function void print();
    string ram;
    ram = ram_level == 2 ? "one 1 GiB page" : "2 MiB chunks";
    $display("%s",
             $sformatf(
                 {"tb: Sv39: %s leaves, RAM %s (chunks %0d %0d %0d), I/O levels %0d %0d %0d %0d,",
                  " global %0d; ASIDs 0x%04h 0x%04h; alias window 0x%016h;",
                  " leaves 1G/2M/4K %0d/%0d/%0d, %0d with A or D clear"}, user ? "U" : "S", ram,
                   chunk_level[0], chunk_level[1], chunk_level[2], io_level[0], io_level[1],
                   io_level[2], io_level[3], global_id, asid[0], asid[1], alias_va, n_leaves[2],
                   n_leaves[1], n_leaves[0], n_ad_clear));
  endfunction
endclass
