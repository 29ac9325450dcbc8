// Sparse memory of 32-byte beats

class chl_write_report;
  int id;
  longint unsigned addr;
  logic [255:0] data[$];
  int resp;
endclass

class chl_mem_store;
  logic [255:0] beats[longint unsigned];
  chl_rng rng = new(7);
  mailbox #(chl_write_report) reports = new();
  int random_fills;

  // Fill a never-written beat with random data on first read
  function logic [255:0] read(longint unsigned addr);
    longint unsigned key = addr >> 5;
    if (!beats.exists(key)) begin
      beats[key] = rng.beat();
      random_fills++;
    end
    return beats[key];
  endfunction

  function void write(longint unsigned addr, logic [255:0] data);
    beats[addr>>5] = data;
  endfunction

  // Write the bytes that WSTRB sets
  function void write_bytes(longint unsigned addr, logic [255:0] data, logic [31:0] strobe);
    logic [255:0] merged;
    if (&strobe) begin
      write(addr, data);
      return;
    end
    merged = read(addr);
    for (int b = 0; b < 32; b++) if (strobe[b]) merged[8*b+:8] = data[8*b+:8];
    write(addr, merged);
  endfunction

  function bit written(longint unsigned addr);
    return beats.exists(addr >> 5);
  endfunction
endclass

class chl_axi_burst;
  int id;
  longint unsigned addr;
  int beats;
  int done;
  longint unsigned due;
  bit never;
  bit dropped;
  bit error[$];
  logic [255:0] data[$];
  logic [31:0] strobes[$];
endclass

class chl_error_range;
  longint unsigned low;
  longint unsigned high;
  bit reads;
  bit writes;
  int remaining;
  longint unsigned after;
endclass
