  localparam int StoreWordWidth = ORDER_ENTRY_WIDTH + 1;
  localparam int WayWordWidth = BOOK_WAY_WIDTH + 1;

  // the parity bit is the top bit of every {parity, data} word
  function automatic logic [StoreWordWidth-1:0] store_word(logic [StoreWordWidth-1:0] word,
                                                           bit invert);
    word[StoreWordWidth-1] = invert ? ~word[StoreWordWidth-1] : ^word[StoreWordWidth-2:0];
    return word;
  endfunction

  function automatic logic [WayWordWidth-1:0] way_word(logic [WayWordWidth-1:0] word, bit invert);
    word[WayWordWidth-1] = invert ? ~word[WayWordWidth-1] : ^word[WayWordWidth-2:0];
    return word;
  endfunction

  // index RAM of one way of one half, numbered half * BOOK_WAYS + way
  function automatic int way_ram(int index);
    return (index / (NUM_BOOK_BUCKETS * BOOK_WAYS)) * BOOK_WAYS + index % BOOK_WAYS;
  endfunction

  function automatic logic [WayWordWidth-1:0] read_way_ram(int index);
    int bucket = (index / BOOK_WAYS) % NUM_BOOK_BUCKETS;
    case (way_ram(index))
      0: return u_dut.u_index.g_half[0].g_way[0].u_ram.g_flop.mem[bucket];
      1: return u_dut.u_index.g_half[0].g_way[1].u_ram.g_flop.mem[bucket];
      2: return u_dut.u_index.g_half[0].g_way[2].u_ram.g_flop.mem[bucket];
      3: return u_dut.u_index.g_half[0].g_way[3].u_ram.g_flop.mem[bucket];
      4: return u_dut.u_index.g_half[0].g_way[4].u_ram.g_flop.mem[bucket];
      5: return u_dut.u_index.g_half[0].g_way[5].u_ram.g_flop.mem[bucket];
      6: return u_dut.u_index.g_half[0].g_way[6].u_ram.g_flop.mem[bucket];
      7: return u_dut.u_index.g_half[0].g_way[7].u_ram.g_flop.mem[bucket];
      8: return u_dut.u_index.g_half[1].g_way[0].u_ram.g_flop.mem[bucket];
      9: return u_dut.u_index.g_half[1].g_way[1].u_ram.g_flop.mem[bucket];
      10: return u_dut.u_index.g_half[1].g_way[2].u_ram.g_flop.mem[bucket];
      11: return u_dut.u_index.g_half[1].g_way[3].u_ram.g_flop.mem[bucket];
      12: return u_dut.u_index.g_half[1].g_way[4].u_ram.g_flop.mem[bucket];
      13: return u_dut.u_index.g_half[1].g_way[5].u_ram.g_flop.mem[bucket];
      14: return u_dut.u_index.g_half[1].g_way[6].u_ram.g_flop.mem[bucket];
      15: return u_dut.u_index.g_half[1].g_way[7].u_ram.g_flop.mem[bucket];
      default: return 'x;
    endcase
  endfunction

  task automatic write_way_ram(int index, logic [WayWordWidth-1:0] word);
    int bucket = (index / BOOK_WAYS) % NUM_BOOK_BUCKETS;
    case (way_ram(index))
      0: u_dut.u_index.g_half[0].g_way[0].u_ram.g_flop.mem[bucket] = word;
      1: u_dut.u_index.g_half[0].g_way[1].u_ram.g_flop.mem[bucket] = word;
      2: u_dut.u_index.g_half[0].g_way[2].u_ram.g_flop.mem[bucket] = word;
      3: u_dut.u_index.g_half[0].g_way[3].u_ram.g_flop.mem[bucket] = word;
      4: u_dut.u_index.g_half[0].g_way[4].u_ram.g_flop.mem[bucket] = word;
      5: u_dut.u_index.g_half[0].g_way[5].u_ram.g_flop.mem[bucket] = word;
      6: u_dut.u_index.g_half[0].g_way[6].u_ram.g_flop.mem[bucket] = word;
      7: u_dut.u_index.g_half[0].g_way[7].u_ram.g_flop.mem[bucket] = word;
      8: u_dut.u_index.g_half[1].g_way[0].u_ram.g_flop.mem[bucket] = word;
      9: u_dut.u_index.g_half[1].g_way[1].u_ram.g_flop.mem[bucket] = word;
      10: u_dut.u_index.g_half[1].g_way[2].u_ram.g_flop.mem[bucket] = word;
      11: u_dut.u_index.g_half[1].g_way[3].u_ram.g_flop.mem[bucket] = word;
      12: u_dut.u_index.g_half[1].g_way[4].u_ram.g_flop.mem[bucket] = word;
      13: u_dut.u_index.g_half[1].g_way[5].u_ram.g_flop.mem[bucket] = word;
      14: u_dut.u_index.g_half[1].g_way[6].u_ram.g_flop.mem[bucket] = word;
      15: u_dut.u_index.g_half[1].g_way[7].u_ram.g_flop.mem[bucket] = word;
      default: ;
    endcase
  endtask

  task automatic set_parity(table_e table_id, int index, bit invert);
    if (table_id == TABLE_ORDER_STORE)
      u_dut.u_store.u_ram.g_flop.mem[index] =
          store_word(u_dut.u_store.u_ram.g_flop.mem[index], invert);
    else write_way_ram(index, way_word(read_way_ram(index), invert));
  endtask

  task automatic invert_parity(table_e table_id, int index);
    set_parity(table_id, index, 1'b1);
  endtask

  task automatic restore_parity(table_e table_id, int index);
    set_parity(table_id, index, 1'b0);
  endtask

  // every free-list word that holds the slot, as {parity, slot}
  function automatic int invert_free_slot(slot_t slot);
    int words = 0;
    for (int address = 0; address < NUM_ORDERS; address++) begin
      if (u_dut.u_free_list.u_ram.g_flop.mem[address][SLOT_WIDTH-1:0] == slot) begin
        u_dut.u_free_list.u_ram.g_flop.mem[address][SLOT_WIDTH] =
              ~u_dut.u_free_list.u_ram.g_flop.mem[address][SLOT_WIDTH];
        words++;
      end
    end
    return words;
  endfunction
