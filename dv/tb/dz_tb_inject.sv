// Error-injection backdoor: bit flips in the behavioral SRAM models, bound from the testbench only.
package dz_tb_inject_pkg;

  localparam int unsigned MaxWidth = 2048;  // widest RAM word handled
  localparam int unsigned CodeBits = 72;    // SECDED (72,64) word of the data RAMs

  typedef logic [MaxWidth-1:0] word_t;

  typedef enum int {
    RamOther,
    RamData,
    RamTagLoad,
    RamTagMain
  } ram_kind_e;

  // One flip of one or two bits in one RAM word, and what the RAM saw of that word afterwards
  class dz_tb_flip;
    int     ram;
    int     word;
    word_t  mask;
    int     bits;
    bit     applied;
    longint apply_cycle;
    word_t  original;
    word_t  injected;
    int     reads;          // RAM reads of the word while it held the flip
    longint first_read;
    bit     written;        // the word was rewritten, so the flip is gone
    bit     restored;       // rewritten with exactly its value before the flip
    word_t  written_value;
    longint write_cycle;
  endclass

  class dz_tb_ram;
    int          id;
    string       path;
    int          depth;
    int          width;
    ram_kind_e   kind;
    int          cache;
    int          bank;
    int          way;
    dz_tb_flip   pending[$];  // applied at the next falling edge
    dz_tb_flip   open[$];     // applied and not yet rewritten
    bit          peek_req;
    int          peek_word;
    word_t       peek_value;
    bit          peek_done;
  endclass

  dz_tb_ram   rams[$];
  dz_tb_flip  flips[$];

  // Kept out of line, because every bound RAM calls them and inlined copies swell the C++
  // Index after the bracket that follows key in path, or -1
  function automatic int index_after(string path, string key);
    /* verilator no_inline_task */
    int value;
    int at;
    at = -1;
    for (int i = 0; i + key.len() <= path.len(); i++) begin
      if (path.substr(i, i + key.len() - 1) == key) begin
        at = i + key.len();
        break;
      end
    end
    if (at < 0) begin
      return -1;
    end
    value = 0;
    while (at < path.len() && path[at] >= "0" && path[at] <= "9") begin
      value = value * 10 + int'(path[at] - "0");
      at++;
    end
    return value;
  endfunction

  function automatic bit contains(string path, string key);
    /* verilator no_inline_task */
    for (int i = 0; i + key.len() <= path.len(); i++) begin
      if (path.substr(i, i + key.len() - 1) == key) begin
        return 1;
      end
    end
    return 0;
  endfunction

  function automatic dz_tb_ram register(string path, int depth, int width);
    dz_tb_ram r;
    r = new();
    r.id = rams.size();
    r.path = path;
    r.depth = depth;
    r.width = width;
    r.cache = index_after(path, "gen_cache[");
    r.bank = -1;
    r.way = index_after(path, "gen_way[");
    if (contains(path, ".u_data.")) begin
      r.kind = RamData;
      r.bank = index_after(path, "gen_bank[");
    end else if (contains(path, ".u_tag_load.")) begin
      r.kind = RamTagLoad;
    end else if (contains(path, ".u_tag_main.")) begin
      r.kind = RamTagMain;
    end else begin
      r.kind = RamOther;
    end
    if (width > MaxWidth) begin
      $error("dz_tb_inject: %s is %0d bits wide, more than the backdoor handles", path, width);
    end
    rams.push_back(r);
    return r;
  endfunction

  // Data RAM of one bank and way, or a tag RAM of one way (bank ignored)
  function automatic dz_tb_ram find(ram_kind_e kind, int cache, int bank, int way);
    foreach (rams[k]) begin
      if (rams[k].kind == kind && rams[k].cache == cache && rams[k].way == way &&
          (kind != RamData || rams[k].bank == bank)) begin
        return rams[k];
      end
    end
    return null;
  endfunction

  // Queue a flip; the bound model applies it at the next falling edge
  function automatic dz_tb_flip flip(dz_tb_ram r, int word, word_t mask, int bits);
    dz_tb_flip f;
    f = new();
    f.ram = r.id;
    f.word = word;
    f.mask = mask;
    f.bits = bits;
    r.pending.push_back(f);
    flips.push_back(f);
    return f;
  endfunction

  // Mask of one or two distinct bits inside [low, low + span)
  function automatic word_t random_mask(int low, int span, int bits);
    word_t mask;
    int first;
    int second;
    mask = '0;
    first = low + int'($urandom_range(span - 1));
    mask[first] = 1'b1;
    if (bits == 2) begin
      second = low + int'($urandom_range(span - 2));
      if (second >= first) begin
        second++;
      end
      mask[second] = 1'b1;
    end
    return mask;
  endfunction

endpackage

module dz_tb_inject_ram #(
  parameter int unsigned Depth = 64,
  parameter int unsigned Width = 64,
  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1
) (
  input logic                 clk_i,
  input logic                 rd_i,
  input logic [AddrWidth-1:0] rd_addr_i,
  input logic                 wr_i,
  input logic [AddrWidth-1:0] wr_addr_i,
  input logic [    Width-1:0] wr_data_i
);

  import dz_tb_inject_pkg::*;

  dz_tb_ram ram;

  initial begin
    ram = register($sformatf("%m"), Depth, Width);
  end

  // FLIPS AND PEEKS
  // Applied between clock edges, so the RAM's own read and write of this cycle see a stable word
  always @(negedge clk_i) begin
    if (ram != null && ram.pending.size() != 0) begin
      foreach (ram.pending[k]) begin
        dz_tb_flip f;
        f = ram.pending[k];
        f.original = '0;
        f.original[Width-1:0] = gen_flops.storage[f.word];
        gen_flops.storage[f.word] = gen_flops.storage[f.word] ^ f.mask[Width-1:0];
        f.injected = '0;
        f.injected[Width-1:0] = gen_flops.storage[f.word];
        f.applied = 1'b1;
        f.apply_cycle = longint'(dz_tb_pkg::cycle);
        ram.open.push_back(f);
      end
      ram.pending.delete();
    end
    if (ram != null && ram.peek_req) begin
      ram.peek_value = '0;
      ram.peek_value[Width-1:0] = gen_flops.storage[ram.peek_word];
      ram.peek_req = 1'b0;
      ram.peek_done = 1'b1;
    end
  end

  // WATCH
  always @(posedge clk_i) begin
    if (ram != null && ram.open.size() != 0) begin
      for (int k = ram.open.size() - 1; k >= 0; k--) begin
        dz_tb_flip f;
        f = ram.open[k];
        if (rd_i && 32'(rd_addr_i) == f.word) begin
          if (f.reads == 0) begin
            f.first_read = longint'(dz_tb_pkg::cycle);
          end
          f.reads++;
        end
        if (wr_i && 32'(wr_addr_i) == f.word) begin
          f.written = 1'b1;
          f.write_cycle = longint'(dz_tb_pkg::cycle);
          f.written_value = '0;
          f.written_value[Width-1:0] = wr_data_i;
          f.restored = (wr_data_i == f.original[Width-1:0]);
          ram.open.delete(k);
        end
      end
    end
  end

endmodule

bind dz_sram_sp dz_tb_inject_ram #(
  .Depth(Depth),
  .Width(Width)
) u_inject (
  .clk_i    (clk_i),
  .rd_i     (req_i && !we_i),
  .rd_addr_i(addr_i),
  .wr_i     (req_i && we_i),
  .wr_addr_i(addr_i),
  .wr_data_i(wdata_i)
);

bind dz_sram_1r1w dz_tb_inject_ram #(
  .Depth(Depth),
  .Width(Width)
) u_inject (
  .clk_i    (clk_i),
  .rd_i     (re_i),
  .rd_addr_i(raddr_i),
  .wr_i     (we_i),
  .wr_addr_i(waddr_i),
  .wr_data_i(wdata_i)
);
