package mpim_host_pkg;
  import mpim_pkg::*;

  localparam int unsigned BeatAddrW = AddrW - 6;
  localparam int unsigned PageW = SectorAddrW - 4;
  localparam int unsigned BeatsW = 7;

  typedef logic [BeatAddrW-1:0] beat_addr_t;
  typedef logic [BeatsW-1:0] beats_t;
  typedef logic [PageW-1:0] page_t;

  typedef struct packed {
    logic [HostDataW-1:0] data;
    logic [HostStrbW-1:0] strb;
  } host_wbeat_t;

  typedef enum logic [1:0] {
    WriteKindPass  = 2'd0,
    WriteKindDesc  = 2'd1,
    WriteKindError = 2'd2
  } write_kind_e;

  // incr, full width, aligned, inside one 4 KiB page
  function automatic logic burst_legal(logic [11:0] offset, logic [7:0] len, logic [2:0] size,
                                       logic [1:0] burst);
    return (burst == AxiBurstIncr) && (size == HostAxiSize) && (offset[5:0] == '0) &&
        ((9'(offset[11:6]) + 9'(len)) < 9'd64);
  endfunction

  // sector of the last beat within the page, for a legal burst
  function automatic logic [3:0] last_sector(logic [5:0] beat, logic [5:0] len);
    return 4'((beat + len) >> 2);
  endfunction

  // host beats of the piece that starts at beat offset 'offset' of its sector
  function automatic logic [2:0] piece_beats(logic [1:0] offset, beats_t left);
    logic [2:0] to_sector_end;
    to_sector_end = 3'd4 - {1'b0, offset};
    return (left < BeatsW'(to_sector_end)) ? left[2:0] : to_sector_end;
  endfunction

  function automatic beat_addr_t next_sector(logic [BeatAddrW-3:0] sector);
    return {sector + 1'b1, 2'b00};
  endfunction

endpackage
