// Voltage-buffer controller

class chl_vbc;
  virtual chl_axis_bus vif;
  chl_rng rng;
  real ready_rate = 1.0;
  int checks;
  int errors;
  int received;
  mailbox #(logic [127:0]) records = new();

  function new(virtual chl_axis_bus bus, longint unsigned seed);
    vif = bus;
    rng = new(seed);
  endfunction

  function void check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      $display("ERROR: [%0d] vbc: %s", vif.cycles, what);
    end
  endfunction

  task run();
    logic [63:0] beats[$];
    bit held;
    logic [63:0] held_data;
    bit held_last;

    vif.tready <= 1'b0;
    forever begin
      @(vif.cb);
      if (!vif.cb.rst_n) begin
        beats.delete();
        held = 0;
      end else begin
        // Check that an offered beat stays until taken
        if (held) begin
          check(vif.cb.tvalid, "tvalid dropped before tready");
          check(vif.cb.tdata == held_data && vif.cb.tlast == held_last, "trigger beat changed before tready");
        end
        held = vif.cb.tvalid && !vif.cb.tready;
        held_data = vif.cb.tdata;
        held_last = vif.cb.tlast;

        if (vif.cb.tvalid && vif.cb.tready) begin
          beats.push_back(vif.cb.tdata);
          if (vif.cb.tlast) begin
            check(beats.size() == 2, $sformatf("trigger record of %0d beats", beats.size()));
            if (beats.size() == 2) begin
              records.put({beats[1], beats[0]});
              received++;
            end
            beats.delete();
          end
        end
      end
      vif.tready <= vif.cb.rst_n && (ready_rate >= 1.0 || rng.chance(ready_rate));
    end
  endtask
endclass
