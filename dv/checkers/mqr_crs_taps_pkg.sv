// crs symbols, estimate slots and time taps
package mqr_crs_taps_pkg;

  // crs symbols of a port group below nsym, in order
  function automatic int crs_symbols(input int group, input int ports, input bit cp_ext, input int nsym,
                                     output int pos[4]);
    int all[4];
    int total;
    int count;
    count = 0;
    for (int i = 0; i < 4; i++) pos[i] = -1;
    if (group == 0) begin
      all   = cp_ext ? '{0, 3, 6, 9} : '{0, 4, 7, 11};
      total = 4;
    end else begin
      all   = cp_ext ? '{1, 7, -1, -1} : '{1, 8, -1, -1};
      total = (ports == 4) ? 2 : 0;
    end
    for (int i = 0; i < total; i++) begin
      if (all[i] < nsym) begin
        pos[count] = all[i];
        count++;
      end
    end
    return count;
  endfunction

  // ordinal of a crs symbol among those of its group, -1 for any other symbol
  function automatic int crs_ordinal(input int group, input bit cp_ext, input int sym);
    int pos[4];
    int count;
    count = crs_symbols(group, 4, cp_ext, 14, pos);
    for (int i = 0; i < count; i++) if (pos[i] == sym) return i;
    return -1;
  endfunction

  // port group of a crs symbol, -1 for a symbol without crs
  function automatic int crs_group(input bit cp_ext, input int sym);
    if (crs_ordinal(1, cp_ext, sym) >= 0) return 1;
    if (crs_ordinal(0, cp_ext, sym) >= 0) return 0;
    return -1;
  endfunction

  // slot within the group; group 1 alternates between slot pairs by context
  function automatic int estimate_slot(input int group, input int ordinal, input int ctx);
    return ordinal + ((group == 1) ? 2 * (ctx % 2) : 0);
  endfunction

  // slot among the eight of both groups, as the estimate store banks them
  function automatic int store_slot(input int group, input int ordinal, input int ctx);
    return 4 * group + estimate_slot(group, ordinal, ctx);
  endfunction

  // one or two taps of symbol sym in a group, as ordinals and crs symbols;
  // 0 when the group has no crs symbol in the subframe
  function automatic int crs_taps(input int group, input int ports, input bit cp_ext, input int nsym, input int sym,
                                  output int ordinal[2], output int tap_sym[2]);
    int pos[4];
    int count;
    int taps;
    count = crs_symbols(group, ports, cp_ext, nsym, pos);
    taps = 0;
    ordinal = '{-1, -1};
    tap_sym = '{-1, -1};
    if (count == 0) return 0;

    if (count == 1 || sym < pos[0]) begin
      ordinal[0] = 0;
      taps = 1;
    end else if (sym > pos[count-1]) begin
      ordinal = '{count - 2, count - 1};
      taps = 2;
    end else begin
      for (int i = 0; i < count; i++) begin
        if (pos[i] == sym) begin
          ordinal[0] = i;
          taps = 1;
        end else if (i + 1 < count && pos[i] < sym && sym < pos[i+1]) begin
          ordinal = '{i, i + 1};
          taps = 2;
        end
      end
    end

    for (int t = 0; t < taps; t++) tap_sym[t] = pos[ordinal[t]];
    return taps;
  endfunction

endpackage
