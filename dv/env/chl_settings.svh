// Register settings of a run

class chl_settings;
  int beam_id = 0;
  int resync_limit = 1024;
  int stale_limit = 64;
  int spectrum_period = 0;
  int alpha_shift = 6;
  int clip_sq = 'h40;
  int sat_level = 'hFF;
  int seed_var = 25600;
  int kurt_low = 0;
  int kurt_high = 0;
  int zero_dm_sq = 0;
  longint unsigned tm_base = 0;
  int tm_tiles = 64;
  longint unsigned s1_base = 0;
  int s1_blocks = 36;
  longint unsigned cand_base = 0;
  int cand_records = 16;
  int starve_limit = 64;
  int mem_timeout = 65535;
  int bxs_min_count = 'h80;
  int bxs_clip = 'h30;
  int out_frac = 'h1A;
  int mask_frac = 'h80;
  int delta_dm = 8;
  int delta_t = 'h10;
  int storm_limit = 16;
  int irq_count = 1;
  int irq_time = 0;
  int irq_enable = 0;

  // Place the three rings apart, with address bits above 32 set
  function void place_rings(int num_channels, int num_coarse);
    longint unsigned top = 64'h80_0000_0000;
    longint unsigned tm_bytes = longint'(tm_tiles) * num_channels * BEAT_BYTES;
    longint unsigned s1_bytes = longint'(num_coarse) * (num_channels / SUBBAND_CHANNELS) * 512 * s1_blocks;

    tm_base = top + 64'h10_0000;
    s1_base = align(tm_base + tm_bytes + 64'h1000);
    cand_base = align(s1_base + s1_bytes + 64'h1000);
  endfunction

  function longint unsigned align(longint unsigned addr);
    return (addr + 64'hFFF) & ~64'hFFF;
  endfunction

  function longint unsigned tm_end(int num_channels);
    return tm_base + longint'(tm_tiles) * num_channels * BEAT_BYTES;
  endfunction

  function longint unsigned s1_end(int num_channels, int num_coarse);
    return s1_base + longint'(num_coarse) * (num_channels / SUBBAND_CHANNELS) * 512 * s1_blocks;
  endfunction

  function bit [31:0] norm_ctrl();
    return (alpha_shift & 'hF) | ((clip_sq & 'hFF) << 8) | ((sat_level & 'hFF) << 16);
  endfunction

  function bit [31:0] rfi_ctrl();
    return (kurt_low & 'hFF) | ((kurt_high & 'hFF) << 8) | ((zero_dm_sq & 'hFF) << 16);
  endfunction

  function bit [31:0] bxs_ctrl();
    return (bxs_min_count & 'h1FF) | ((bxs_clip & 'hFF) << 16);
  endfunction

  function bit [31:0] bxs_ctrl2();
    return (out_frac & 'hFF) | ((mask_frac & 'hFF) << 8);
  endfunction

  function bit [31:0] clu_ctrl();
    return (delta_dm & 'hFF) | ((delta_t & 'hFF) << 8) | ((storm_limit & 'hFFFF) << 16);
  endfunction

  function bit [31:0] irq_coal();
    return (irq_count & 'hFF) | ((irq_time & 'hFF_FFFF) << 8);
  endfunction
endclass
