// Delay and threshold tables

class chl_tables;
  int num_channels;
  int num_coarse;
  int num_subbands;
  int num_dms;
  bit chmask[];
  int k1[];
  int k2[];
  int dmc[];
  int dmf[];
  int thresh[NUM_WIDTHS];

  function new(int channels, int coarse);
    num_channels = channels;
    num_coarse = coarse;
    num_subbands = num_channels / SUBBAND_CHANNELS;
    num_dms = FINE_PER_COARSE * num_coarse;
    chmask = new[num_channels];
    k1 = new[num_channels];
    k2 = new[num_subbands];
    dmc = new[num_coarse];
    dmf = new[num_dms];
  endfunction

  function int entries(int table_id);
    case (table_id)
      TBL_CHMASK: return num_channels;
      TBL_K1: return num_channels;
      TBL_K2: return num_subbands;
      TBL_DMC: return num_coarse;
      TBL_DMF: return num_dms;
      TBL_THRESH: return NUM_WIDTHS;
      default: return 0;
    endcase
  endfunction

  function int get(int table_id, int index);
    case (table_id)
      TBL_CHMASK: return int'(chmask[index]);
      TBL_K1: return k1[index];
      TBL_K2: return k2[index];
      TBL_DMC: return dmc[index];
      TBL_DMF: return dmf[index];
      TBL_THRESH: return thresh[index];
      default: return 0;
    endcase
  endfunction

  function void set(int table_id, int index, int value);
    case (table_id)
      TBL_CHMASK: chmask[index] = value[0];
      TBL_K1: k1[index] = value & 'hFFFF;
      TBL_K2: k2[index] = value & 'hFFFF;
      TBL_DMC: dmc[index] = value & 'hFFFF;
      TBL_DMF: dmf[index] = value & 'hFFFF;
      TBL_THRESH: thresh[index] = value & 'hFFFF;
      default: ;
    endcase
  endfunction

  function chl_tables copy();
    chl_tables twin = new(num_channels, num_coarse);
    for (int table_id = TBL_CHMASK; table_id <= TBL_THRESH; table_id++)
      for (int i = 0; i < entries(table_id); i++) twin.set(table_id, i, get(table_id, i));
    return twin;
  endfunction

  function bit same_table(chl_tables other, int table_id);
    for (int i = 0; i < entries(table_id); i++) if (get(table_id, i) != other.get(table_id, i)) return 0;
    return 1;
  endfunction

  // Build a dispersion set over 1.2 to 1.5 GHz whose largest sweep is max_sweep samples
  function void make_default(int max_sweep, int threshold = 1536);
    real f_low = 1.2;
    real f_high = 1.5;
    real span = 1.0 / (f_low * f_low) - 1.0 / (f_high * f_high);
    real fraction[] = new[num_channels];

    for (int c = 0; c < num_channels; c++) begin
      real f = f_low + (f_high - f_low) * real'(c) / real'(num_channels);
      fraction[c] = (1.0 / (f_low * f_low) - 1.0 / (f * f)) / span;
      chmask[c] = 0;
    end

    for (int c = 0; c < num_channels; c++) begin
      int first = c - c % SUBBAND_CHANNELS;
      k1[c] = int'($floor(65536.0 * (fraction[c] - fraction[first]) + 0.5));
    end

    for (int s = 0; s < num_subbands; s++)
      k2[s] = int'($floor(65535.0 * fraction[s*SUBBAND_CHANNELS] + 0.5));

    for (int dm = 0; dm < num_dms; dm++)
      dmf[dm] = int'($floor(real'(max_sweep) * real'(dm) / real'(num_dms - 1) + 0.5));

    for (int d = 0; d < num_coarse; d++) dmc[d] = dmf[FINE_PER_COARSE*d+FINE_PER_COARSE/2];

    foreach (thresh[w]) thresh[w] = threshold;
  endfunction

  // Read the generated table file format
  function bit load(string path);
    int fd = $fopen(path, "r");
    string line;
    int table_id;
    int index;
    int value;

    if (fd == 0) return 0;
    while ($fgets(line, fd) > 0) begin
      if (line.len() == 0 || line[0] == "#") continue;
      if ($sscanf(line, "%d %d %h", table_id, index, value) != 3) continue;
      if (index >= 0 && index < entries(table_id)) set(table_id, index, value);
    end
    $fclose(fd);
    return 1;
  endfunction

  // Delays as tabled
  function int delta1(int channel, int coarse);
    longint product = longint'(dmc[coarse]) * longint'(k1[channel]) + 64'd32768;
    longint value = product >>> 16;
    return int'(value > DELAY1_MAX ? DELAY1_MAX : value);
  endfunction

  function int raw2(int subband, int dm);
    longint product = longint'(dmf[dm]) * longint'(k2[subband]) + 64'd32768;
    longint value = product >>> 16;
    return int'(value > DELAY2_MAX ? DELAY2_MAX : value);
  endfunction

  function int delta2(int subband, int dm);
    int top = raw2(subband, FINE_PER_COARSE * (dm / FINE_PER_COARSE) + FINE_PER_COARSE - 1);
    int low = top - SPREAD_MAX;
    int value = raw2(subband, dm);
    if (value < low) value = low;
    if (value > top) value = top;
    return value;
  endfunction

  function int delay(int channel, int dm);
    return delta1(channel, dm / FINE_PER_COARSE) + delta2(channel / SUBBAND_CHANNELS, dm);
  endfunction

  function int max_delay(int dm);
    int value = 0;
    for (int c = 0; c < num_channels; c++) if (delay(c, dm) > value) value = delay(c, dm);
    return value;
  endfunction
endclass
