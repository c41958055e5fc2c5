  // figures of the last image check
  int unsigned img_stored_bytes = 0;
  int unsigned img_granules = 0;
  int unsigned img_lz4 = 0;
  int unsigned img_raw = 0;
  int unsigned img_trivial = 0;
  int unsigned img_zero = 0;

  function automatic bit [35:0] entry_addr(bit [26:0] g);
    return {cfg_stt_base, 31'b0} + 36'(g) * 36'd16;
  endfunction

  function automatic bit [127:0] read_entry(bit [26:0] g);
    bit [511:0] beat;
    bit [35:0] addr;
    addr = entry_addr(g);
    beat = u_dram.read_beat(addr);
    return beat[8*addr[5:0]+:128];
  endfunction

  function automatic void write_entry(bit [26:0] g, bit [127:0] entry);
    bit [511:0] beat;
    bit [35:0] addr;
    addr = entry_addr(g);
    beat = u_dram.read_beat(addr);
    beat[8*addr[5:0]+:128] = entry;
    u_dram.write_beat(addr, beat);
  endfunction

  // word w of a free-list sector
  function automatic bit [31:0] list_word(bit [27:0] sector, int w);
    bit [511:0] beat;
    beat = u_dram.read_beat({sector, 8'b0} + 36'(4 * w));
    return beat[32*(w%16)+:32];
  endfunction

  function automatic bit [7:0] sector_byte(bit [27:0] sector, int offset);
    return u_dram.read_byte({sector, 8'b0} + 36'(offset));
  endfunction

  function automatic void write_sector_byte(bit [27:0] sector, int offset, bit [7:0] value);
    u_dram.write_byte({sector, 8'b0} + 36'(offset), value);
  endfunction

  // the stored block of an LZ4 or RAW entry, gathered from its sectors
  function automatic granule_t gather(bit [127:0] entry, int length);
    granule_t block;
    block = '0;
    for (int k = 0; k < length; k++) block[8*k+:8] = sector_byte(entry[28*(k/256)+:28], k % 256);
    return block;
  endfunction

  // decodes one entry, and returns an empty string when it holds the expected granule
  function automatic string decode_entry(bit [26:0] g, bit [127:0] entry, granule_t want,
                                         bit check_data, output granule_t got);
    int length;
    int decoded;
    bit [1:0] fmt;
    granule_t block;
    length = int'(entry[122:112]);
    fmt = entry[124:123];
    got = '0;
    if (entry[127:126] != 0) return "reserved bits set";
    case (fmt)
      2'd0: begin
        if (entry[122:0] != 0) return $sformatf("ZERO entry not all zero (%h)", entry);
        got = '0;
      end
      2'd1: begin
        if (length != 14) return $sformatf("TRIVIAL entry length %0d", length);
        block = '0;
        block[111:0] = entry[111:0];
        decoded = jg_lz4_decompress(block, 14, got);
        if (decoded != 1024) return $sformatf("TRIVIAL block decodes to %0d bytes", decoded);
      end
      2'd2: begin
        if (length < 1 || length > 768) return $sformatf("LZ4 length %0d", length);
        block = gather(entry, length);
        decoded = jg_lz4_decompress(block, length, got);
        if (decoded != 1024) return $sformatf("LZ4 block of %0d bytes decodes to %0d", length, decoded);
      end
      default: begin
        if (length != 1024) return $sformatf("RAW length %0d", length);
        got = gather(entry, 1024);
      end
    endcase
    if (check_data && got != want) begin
      for (int b = 0; b < 1024; b++)
        if (got[8*b+:8] != want[8*b+:8])
          return $sformatf("format %0d byte %0d expected %02h got %02h", fmt, b, want[8*b+:8],
                           got[8*b+:8]);
    end
    return "";
  endfunction

  function automatic bit is_trivial(granule_t value);
    if (value == '0) return 0;
    for (int b = 1; b < 1019; b++) if (value[8*b+:8] != value[7:0]) return 0;
    return 1;
  endfunction

  // A sector that the test placed outside the data region is taken over by the block once its
  // granule is rewritten or zeroed, so after FLUSH it may be held by a granule or be free.
  function automatic bit placed_outside(bit [27:0] sector);
    return (sector < cfg_data_first || sector > cfg_data_last) && u_dram.placed.exists(sector) &&
           !u_dram.in_table({sector, 8'b0});
  endfunction

  // sectors outside the data region are counted apart
  function automatic bit image_sector(bit [27:0] sector, bit [31:0] bump, ref int unsigned outside);
    if (sector >= cfg_data_first && sector < bump[27:0]) return 1;
    if (!placed_outside(sector)) return 0;
    outside++;
    return 1;
  endfunction

  // decodes the DRAM image after a FLUSH with no host traffic and accounts for every sector
  task automatic image_check(string where);
    bit [31:0] free_head;
    bit [31:0] bump;
    bit [31:0] free_count;
    bit [31:0] claimed;
    bit [31:0] dirty;
    int owner[bit [27:0]];
    int unsigned owned;
    int unsigned list_sectors;
    int unsigned listed;
    int unsigned owned_outside;
    int unsigned free_outside;
    bit [27:0] sector;
    string why;

    reg_rd(RegFreeHead, free_head);
    reg_rd(RegBump, bump);
    reg_rd(RegFreeCount, free_count);
    reg_rd(RegClaimed, claimed);
    reg_rd(RegDirtyEntries, dirty);
    if (claimed != 0) fail($sformatf("%s: CLAIMED %0d after FLUSH", where, claimed));
    if (dirty != 0) fail($sformatf("%s: DIRTY_ENTRIES %0d after FLUSH", where, dirty));
    if (bump[27:0] < cfg_data_first || bump[27:0] > cfg_data_last + 1)
      fail($sformatf("%s: BUMP %h outside the data region", where, bump));

    img_stored_bytes = 0;
    img_granules = 0;
    img_lz4 = 0;
    img_raw = 0;
    img_trivial = 0;
    img_zero = 0;
    owned = 0;
    owned_outside = 0;
    free_outside = 0;
    foreach (touched[g]) begin
      bit [127:0] entry;
      granule_t want;
      granule_t got;
      int nsec;
      bit check_data;
      entry = read_entry(g);
      want = ref_granule(g);
      // a granule in poison_any may carry the poison bit, and then its data is not checked
      check_data = !poisoned.exists(g) && !unknown_g.exists(g) && !(poison_any.exists(g) && entry[125]);
      if (entry[125] != poisoned.exists(g) && !poison_any.exists(g))
        fail($sformatf("%s: granule %h poison bit %0d, expected %0d", where, g, entry[125],
                       poisoned.exists(g)));
      why = decode_entry(g, entry, want, check_data, got);
      if (why != "") fail($sformatf("%s: granule %h: %s", where, g, why));
      if (check_data) begin
        if (want == '0 && entry[124:123] != 2'd0)
          fail($sformatf("%s: zero granule %h stored as format %0d", where, g, entry[124:123]));
        if (is_trivial(want) && entry[124:123] != 2'd1)
          fail($sformatf("%s: trivial granule %h stored as format %0d", where, g, entry[124:123]));
      end
      img_granules++;
      case (entry[124:123])
        2'd0: img_zero++;
        2'd1: begin
          img_trivial++;
          img_stored_bytes += 14;
        end
        2'd2: begin
          img_lz4++;
          img_stored_bytes += entry[122:112];
        end
        default: begin
          img_raw++;
          img_stored_bytes += 1024;
        end
      endcase
      nsec = int'(sectors_for(jg_fmt_e'(entry[124:123]), entry[122:112]));
      for (int i = 0; i < nsec; i++) begin
        sector = entry[28*i+:28];
        if (!image_sector(sector, bump, owned_outside))
          fail($sformatf("%s: granule %h sector %h outside [DATA_FIRST, BUMP) and not placed", where, g, sector));
        if (owner.exists(sector))
          fail($sformatf("%s: sector %h held by granule %h and by %0d", where, sector, g,
                         owner[sector]));
        owner[sector] = int'(g);
        owned++;
      end
    end

    // free-list stack
    list_sectors = 0;
    listed = 0;
    if (free_head[31]) begin
      sector = free_head[27:0];
      forever begin
        bit [31:0] word;
        if (!image_sector(sector, bump, free_outside))
          fail($sformatf("%s: list sector %h outside [DATA_FIRST, BUMP) and not placed", where, sector));
        if (owner.exists(sector))
          fail($sformatf("%s: list sector %h also held by %0d", where, sector, owner[sector]));
        owner[sector] = -1;
        list_sectors++;
        for (int w = 1; w < 64; w++) begin
          word = list_word(sector, w);
          if (word[31]) begin
            bit [27:0] listed_sector;
            listed_sector = word[27:0];
            if (!image_sector(listed_sector, bump, free_outside))
              fail($sformatf("%s: listed sector %h outside [DATA_FIRST, BUMP) and not placed", where, listed_sector));
            if (owner.exists(listed_sector))
              fail($sformatf("%s: listed sector %h also held by %0d", where, listed_sector,
                             owner[listed_sector]));
            owner[listed_sector] = -2;
            listed++;
          end
        end
        word = list_word(sector, 0);
        if (!word[31]) break;
        if (list_sectors > cfg_data_last - cfg_data_first + 1) fail($sformatf("%s: free list loops", where));
        sector = word[27:0];
      end
    end

    if (owned + list_sectors + listed - owned_outside - free_outside != bump[27:0] - cfg_data_first)
      fail($sformatf("%s: %0d sectors below BUMP, %0d held, %0d list, %0d listed, of them %0d held and %0d free outside the data region",
                     where, bump[27:0] - cfg_data_first, owned, list_sectors, listed, owned_outside, free_outside));
    if (free_count != list_sectors + listed + (cfg_data_last + 1 - bump[27:0]))
      fail($sformatf("%s: FREE_COUNT %0d, image has %0d free", where, free_count,
                     list_sectors + listed + (cfg_data_last + 1 - bump[27:0])));
  endtask

  // one process runs every image check, so that its body is built once
  string image_where = "";
  bit image_busy = 0;

  initial begin
    forever begin
      wait (image_busy);
      image_check(image_where);
      image_busy = 0;
    end
  end

  task automatic check_image(string where);
    image_where = where;
    image_busy = 1;
    wait (!image_busy);
  endtask

  task automatic flush_and_check(string where);
    drain(400000, where);
    run_cmd(OpFlush);
    check_image(where);
  endtask
