// Host memory with access rights and error regions

class mg_top_memory;
  string name;

  // 64-bit words by word address
  logic [63:0] words[longint unsigned];

  // What the modem may touch: readable words and writable bytes per word
  bit readable[longint unsigned];
  logic [7:0] writable[longint unsigned];

  // Address ranges that answer with an error
  typedef struct {
    longint unsigned base;
    longint unsigned size;
    bit write;
  } region_t;
  region_t errors_at[$];

  int unsigned read_violations = 0;
  int unsigned write_violations = 0;

  function new(string name);
    this.name = name;
  endfunction

  // Never-written words read as a fixed pattern of their address
  function logic [63:0] read_word(longint unsigned addr);
    longint unsigned index = addr >> 3;
    if (words.exists(index)) return words[index];
    return {index[31:0] ^ 32'hDEAD_BEEF, ~index[31:0]};
  endfunction

  function void write_word(longint unsigned addr, logic [63:0] data, logic [7:0] strobe);
    logic [63:0] word = read_word(addr);
    for (int b = 0; b < 8; b++) if (strobe[b]) word[8*b+:8] = data[8*b+:8];
    words[addr>>3] = word;
  endfunction

  function byte unsigned read_byte(longint unsigned addr);
    logic [63:0] word = read_word(addr);
    return word[8*(addr%8)+:8];
  endfunction

  function void write_byte(longint unsigned addr, byte unsigned value);
    logic [63:0] data = '0;
    data[8*(addr%8)+:8] = value;
    write_word(addr & ~64'h7, data, 8'h1 << (addr % 8));
  endfunction

  function logic [31:0] read32(longint unsigned addr);
    logic [63:0] word = read_word(addr);
    return addr[2] ? word[63:32] : word[31:0];
  endfunction

  function void write32(longint unsigned addr, logic [31:0] value);
    write_word(addr & ~64'h7, {value, value}, addr[2] ? 8'hF0 : 8'h0F);
  endfunction

  function void write_bytes(longint unsigned addr, input byte unsigned data[]);
    foreach (data[i]) write_byte(addr + i, data[i]);
  endfunction

  function void read_bytes(longint unsigned addr, int unsigned count, ref byte unsigned data[]);
    data = new[count];
    foreach (data[i]) data[i] = read_byte(addr + i);
  endfunction

  // Access rights, whole words from addr for size bytes
  function void allow_read(longint unsigned addr, int unsigned size);
    for (longint unsigned a = addr & ~64'h7; a < addr + size; a += 8) readable[a>>3] = 1'b1;
  endfunction

  function void revoke_read(longint unsigned addr, int unsigned size);
    for (longint unsigned a = addr & ~64'h7; a < addr + size; a += 8) readable.delete(a >> 3);
  endfunction

  // Byte-exact write rights
  function void allow_write(longint unsigned addr, int unsigned size);
    for (longint unsigned a = addr; a < addr + size; a++) begin
      longint unsigned index = a >> 3;
      logic [7:0] mask = writable.exists(index) ? writable[index] : 8'h0;
      mask[a%8] = 1'b1;
      writable[index] = mask;
    end
  endfunction

  function void revoke_write(longint unsigned addr, int unsigned size);
    for (longint unsigned a = addr; a < addr + size; a++) begin
      longint unsigned index = a >> 3;
      if (writable.exists(index)) begin
        logic [7:0] mask = writable[index];
        mask[a%8] = 1'b0;
        if (mask == 0) writable.delete(index);
        else writable[index] = mask;
      end
    end
  endfunction

  function void revoke_all();
    readable.delete();
    writable.delete();
  endfunction

  // Checks made by the subordinate on every beat
  function bit may_read(longint unsigned addr);
    return readable.exists(addr >> 3);
  endfunction

  function bit may_write(longint unsigned addr, logic [7:0] strobe);
    logic [7:0] mask = writable.exists(addr >> 3) ? writable[addr>>3] : 8'h0;
    return (strobe & ~mask) == 0;
  endfunction

  function void add_error(longint unsigned base, longint unsigned size, bit write);
    errors_at.push_back('{base, size, write});
  endfunction

  function void clear_errors();
    errors_at.delete();
  endfunction

  function bit error_at(longint unsigned addr, bit write);
    foreach (errors_at[i]) begin
      if (errors_at[i].write == write && addr >= errors_at[i].base &&
          addr < errors_at[i].base + errors_at[i].size)
        return 1'b1;
    end
    return 1'b0;
  endfunction
endclass
