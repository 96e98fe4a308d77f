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

  task automatic set_parity(table_e table_id, int index, bit invert);
    int bucket = (index / BOOK_WAYS) % NUM_BOOK_BUCKETS;
    if (table_id == TABLE_ORDER_STORE) begin
      u_dut.u_store.u_ram.g_flop.mem[index] =
          store_word(u_dut.u_store.u_ram.g_flop.mem[index], invert);
      return;
    end
    case ((index / (NUM_BOOK_BUCKETS * BOOK_WAYS)) * BOOK_WAYS + index % BOOK_WAYS)
      0:
      u_dut.u_index.g_half[0].g_way[0].u_ram.g_flop.mem[bucket] =
          way_word(u_dut.u_index.g_half[0].g_way[0].u_ram.g_flop.mem[bucket], invert);
      1:
      u_dut.u_index.g_half[0].g_way[1].u_ram.g_flop.mem[bucket] =
          way_word(u_dut.u_index.g_half[0].g_way[1].u_ram.g_flop.mem[bucket], invert);
      2:
      u_dut.u_index.g_half[0].g_way[2].u_ram.g_flop.mem[bucket] =
          way_word(u_dut.u_index.g_half[0].g_way[2].u_ram.g_flop.mem[bucket], invert);
      3:
      u_dut.u_index.g_half[0].g_way[3].u_ram.g_flop.mem[bucket] =
          way_word(u_dut.u_index.g_half[0].g_way[3].u_ram.g_flop.mem[bucket], invert);
      4:
      u_dut.u_index.g_half[0].g_way[4].u_ram.g_flop.mem[bucket] =
          way_word(u_dut.u_index.g_half[0].g_way[4].u_ram.g_flop.mem[bucket], invert);
      5:
      u_dut.u_index.g_half[0].g_way[5].u_ram.g_flop.mem[bucket] =
          way_word(u_dut.u_index.g_half[0].g_way[5].u_ram.g_flop.mem[bucket], invert);
      6:
      u_dut.u_index.g_half[0].g_way[6].u_ram.g_flop.mem[bucket] =
          way_word(u_dut.u_index.g_half[0].g_way[6].u_ram.g_flop.mem[bucket], invert);
      7:
      u_dut.u_index.g_half[0].g_way[7].u_ram.g_flop.mem[bucket] =
          way_word(u_dut.u_index.g_half[0].g_way[7].u_ram.g_flop.mem[bucket], invert);
      8:
      u_dut.u_index.g_half[1].g_way[0].u_ram.g_flop.mem[bucket] =
          way_word(u_dut.u_index.g_half[1].g_way[0].u_ram.g_flop.mem[bucket], invert);
      9:
      u_dut.u_index.g_half[1].g_way[1].u_ram.g_flop.mem[bucket] =
          way_word(u_dut.u_index.g_half[1].g_way[1].u_ram.g_flop.mem[bucket], invert);
      10:
      u_dut.u_index.g_half[1].g_way[2].u_ram.g_flop.mem[bucket] =
          way_word(u_dut.u_index.g_half[1].g_way[2].u_ram.g_flop.mem[bucket], invert);
      11:
      u_dut.u_index.g_half[1].g_way[3].u_ram.g_flop.mem[bucket] =
          way_word(u_dut.u_index.g_half[1].g_way[3].u_ram.g_flop.mem[bucket], invert);
      12:
      u_dut.u_index.g_half[1].g_way[4].u_ram.g_flop.mem[bucket] =
          way_word(u_dut.u_index.g_half[1].g_way[4].u_ram.g_flop.mem[bucket], invert);
      13:
      u_dut.u_index.g_half[1].g_way[5].u_ram.g_flop.mem[bucket] =
          way_word(u_dut.u_index.g_half[1].g_way[5].u_ram.g_flop.mem[bucket], invert);
      14:
      u_dut.u_index.g_half[1].g_way[6].u_ram.g_flop.mem[bucket] =
          way_word(u_dut.u_index.g_half[1].g_way[6].u_ram.g_flop.mem[bucket], invert);
      15:
      u_dut.u_index.g_half[1].g_way[7].u_ram.g_flop.mem[bucket] =
          way_word(u_dut.u_index.g_half[1].g_way[7].u_ram.g_flop.mem[bucket], invert);
      default: ;
    endcase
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
