`include "mqr_defs.vh"

// crs taps package against the c model and the examples of the specification
module tb_crs_taps;

  import mqr_crs_taps_pkg::*;

  `include "mqr_model_dpi.svh"

  // latest crs symbol waited for (RE buffer, section Read gating), -1 for none
  // later and -2 where the section gives no value
  localparam int ONE_PORT[14] = '{-2, 4, 4, 4, 4, 7, 7, 7, 11, 11, 11, 11, -1, -1};
  localparam int FOUR_PORT[14] = '{-2, 4, 8, 8, 8, 8, 8, 8, 11, 11, 11, 11, -1, -1};
  localparam int EXT_ONE_PORT[12] = '{-2, 3, 3, 3, 6, 6, 6, 9, 9, 9, -1, -1};
  localparam int EXT_FOUR_PORT[12] = '{-2, -2, 7, 7, 7, 7, 7, -2, -2, -2, -2, -2};

  int passed = 0;
  int failed = 0;

  function automatic void check(input bit ok, input string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      if (failed <= 40) $display("FAIL: %s", what);
    end
  endfunction

  // latest crs symbol that a data symbol waits for, -1 for none
  function automatic int latest_wait(input int ports, input bit cp_ext, input int nsym, input int sym);
    int latest;
    latest = -1;
    for (int g = 0; g < 2; g++) begin
      int ordinal[2];
      int tap_sym[2];
      int taps;
      taps = crs_taps(g, ports, cp_ext, nsym, sym, ordinal, tap_sym);
      for (int t = 0; t < taps; t++) if (tap_sym[t] >= sym && tap_sym[t] > latest) latest = tap_sym[t];
    end
    return latest;
  endfunction

  initial begin
    // every tap and slot against the model
    for (int cp = 0; cp < 2; cp++) begin
      for (int nsym = 2; nsym <= ((cp != 0) ? 12 : 14); nsym++) begin
        for (int ctx = 0; ctx < `MQR_NUM_CTX; ctx++) begin
          for (int sym = 0; sym < nsym; sym++) begin
            for (int g = 0; g < 2; g++) begin
              int ordinal[2];
              int tap_sym[2];
              int taps;
              int model_taps;
              int model_sym;
              int model_slot;
              int b0;
              int b1;
              int slot;
              taps = crs_taps(g, 4, cp[0], nsym, sym, ordinal, tap_sym);
              model_taps = mqr_dpi_interp_taps(g, cp, nsym, ctx, sym, model_sym, model_slot, b0, b1);
              check(taps == model_taps, $sformatf("cp %0d nsym %0d ctx %0d sym %0d group %0d: %0d taps, model %0d",
                                                  cp, nsym, ctx, sym, g, taps, model_taps));
              for (int t = 0; t < taps && t < model_taps; t++) begin
                slot = estimate_slot(g, ordinal[t], ctx);
                check(tap_sym[t] == ((model_sym >> (8 * t)) & 'hFF) && slot == ((model_slot >> (8 * t)) & 'hFF),
                      $sformatf("cp %0d nsym %0d ctx %0d sym %0d group %0d tap %0d: sym %0d slot %0d, model %0d %0d",
                                cp, nsym, ctx, sym, g, t, tap_sym[t], slot, (model_sym >> (8 * t)) & 'hFF,
                                (model_slot >> (8 * t)) & 'hFF));
              end
            end
          end
        end
      end
    end

    // group and slot of every crs symbol against the model
    for (int cp = 0; cp < 2; cp++) begin
      for (int sym = 0; sym < ((cp != 0) ? 12 : 14); sym++) begin
        int group;
        group = crs_group(cp[0], sym);
        check(group == mqr_dpi_crs_group(int'(`MQR_PORTS_4), cp, sym), $sformatf(
              "cp %0d sym %0d: group %0d, model %0d", cp, sym, group, mqr_dpi_crs_group(int'(`MQR_PORTS_4), cp, sym)));
        if (group < 0) continue;
        for (int ctx = 0; ctx < `MQR_NUM_CTX; ctx++) begin
          int slot;
          slot = estimate_slot(group, crs_ordinal(group, cp[0], sym), ctx);
          check(slot == mqr_dpi_est_slot(2 * group, ctx, cp, sym), $sformatf(
                "cp %0d sym %0d ctx %0d: slot %0d, model %0d", cp, sym, ctx, slot,
                mqr_dpi_est_slot(2 * group, ctx, cp, sym)));
        end
      end
    end

    // one or two ports never use group 1
    for (int ports = 1; ports <= 2; ports++) begin
      int ordinal[2];
      int tap_sym[2];
      check(crs_taps(1, ports, 1'b0, 14, 5, ordinal, tap_sym) == 0, $sformatf("%0d ports: group 1 taps", ports));
    end

    // Interpolator, section Taps: nsym 9 and 11, normal cp
    begin
      int ordinal[2];
      int tap_sym[2];
      check(crs_taps(0, 1, 1'b0, 9, 8, ordinal, tap_sym) == 2 && tap_sym[0] == 4 && tap_sym[1] == 7,
            "nsym 9 sym 8: taps 4 and 7");
      check(crs_taps(0, 1, 1'b0, 11, 10, ordinal, tap_sym) == 2 && tap_sym[0] == 4 && tap_sym[1] == 7,
            "nsym 11 sym 10: taps 4 and 7");
    end

    // RE buffer, section Read gating
    for (int cp = 0; cp < 2; cp++) begin
      int nsym;
      nsym = (cp != 0) ? 12 : 14;
      for (int sym = 1; sym < nsym; sym++) begin
        for (int ports = 1; ports <= 4; ports *= 2) begin
          int expected;
          int got;
          if (cp != 0) expected = (ports == 4) ? EXT_FOUR_PORT[sym] : EXT_ONE_PORT[sym];
          else expected = (ports == 4) ? FOUR_PORT[sym] : ONE_PORT[sym];
          if (expected == -2) continue;
          got = latest_wait(ports, cp[0], nsym, sym);
          check(got == expected, $sformatf("cp %0d, %0d ports, sym %0d: waits for %0d, specification %0d", cp,
                                           ports, sym, got, expected));
        end
      end
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $error("tb_crs_taps failed");
    $finish;
  end

endmodule
