// One bank of a quadrant map. A word holds the entries of the four members of a pass
// side by side. Every access reads the whole word, changes its own member's entry and
// writes the whole word back three cycles after the read, so the word written is always
// the latest one and no write mask is needed. The RAM data and the access's own entry are
// registered before the add, and the three writes still in flight when a read returns
// are forwarded: the two older ones into those registers and the newest one at the
// add.
module wme_agg_bank (
    input logic clk_i,
    input logic rst_ni,
    input logic abort_i,

    // Access from a register, and its entry three cycles later
    input  wme_agg_pkg::bank_op_t op_i,
    output wme_agg_pkg::entry_t   value_o,

    output logic busy_o
);

  import wme_pkg::*;
  import wme_agg_pkg::*;

  // Accesses at the read, add and write stages
  bank_op_t access_q;
  bank_op_t update_q;
  logic write_valid_q;
  map_addr_t write_addr_q;
  word_t write_word_q;
  word_t late_word_q;
  word_t read_word_q;
  entry_t read_entry_q;
  entry_t value_q;

  // Forward decisions, each compared a cycle before it selects. At the read stage the
  // word two accesses ahead is in the write register and the word three ahead, which
  // the RAM is writing in the read cycle, is the late word. At the add stage the word
  // one access ahead is in the write register, and where that access summed the same
  // entry its sum is in the value register.
  logic forward_write_q;
  logic forward_late_q;
  logic forward_near_q;
  logic forward_value_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_q <= '0;
      update_q <= '0;
      write_valid_q <= 1'b0;
      forward_write_q <= 1'b0;
      forward_late_q <= 1'b0;
      forward_near_q <= 1'b0;
      forward_value_q <= 1'b0;
    end else begin
      access_q <= op_i;
      access_q.valid <= op_i.valid && !abort_i;
      update_q <= access_q;
      update_q.valid <= access_q.valid && !abort_i;
      write_valid_q <= update_q.valid && update_q.write && !abort_i;
      forward_write_q <= update_q.valid && update_q.write && (update_q.addr == op_i.addr);
      forward_late_q <= write_valid_q && (write_addr_q == op_i.addr);
      forward_near_q <= update_q.valid && update_q.write && (update_q.addr == access_q.addr);
      forward_value_q <= update_q.valid && update_q.write && (update_q.addr == access_q.addr) &&
          (update_q.member == access_q.member) && access_q.add;
    end
  end

  // RAM. The enables are the valids of reset stages, so an address register that
  // starts from any value is never presented while its valid is low.
  word_t ram_word;

  wme_ram_1r1w #(
      .Depth(MapDepth),
      .Width(WordWidth)
  ) u_ram (
      .clk_i(clk_i),
      .read_enable_i(op_i.valid),
      .read_addr_i(op_i.addr),
      .read_data_o(ram_word),
      .write_enable_i(write_valid_q),
      .write_addr_i(write_addr_q),
      .write_data_i(write_word_q)
  );

  function automatic entry_t field(word_t word, member_id_t member);
    return word[member*EntryWidth+:EntryWidth];
  endfunction

  // Read stage. The entry is picked out here, so the add starts from a register and
  // the member select of the word runs beside it. An access that writes its entry
  // without adding takes zero.
  word_t read_source;

  always_comb begin
    if (forward_write_q) read_source = write_word_q;
    else if (forward_late_q) read_source = late_word_q;
    else read_source = ram_word;
  end

  always_ff @(posedge clk_i) begin
    read_word_q  <= read_source;
    read_entry_q <= access_q.add ? field(read_source, access_q.member) : '0;
  end

  // Add stage
  word_t  read_word;
  word_t  new_word;
  entry_t old_entry;
  entry_t new_entry;

  assign read_word = forward_near_q ? write_word_q : read_word_q;
  assign old_entry = forward_value_q ? value_q : read_entry_q;
  assign new_entry = old_entry + EntryWidth'(update_q.sad);

  always_comb begin
    new_word = read_word;
    new_word[update_q.member*EntryWidth+:EntryWidth] = new_entry;
  end

  // Write stage
  always_ff @(posedge clk_i) begin
    write_addr_q <= update_q.addr;
    write_word_q <= new_word;
    late_word_q <= write_word_q;
    value_q <= new_entry;
  end

  assign value_o = value_q;
  assign busy_o  = access_q.valid || update_q.valid || write_valid_q;

`ifndef SYNTHESIS
  /* verilator lint_off SYNCASYNCNET */  // disable iff of the assertions samples the reset

  // Entries in access order, to check that every add sees the latest value of the
  // entries it carries, forwarded or not
  entry_t shadow_q[MapDepth][Members];
  logic [MapDepth-1:0][Members-1:0] known_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      known_q <= '0;
    end else if (abort_i) begin
      known_q <= '0;
    end else if (update_q.valid && update_q.write) begin
      known_q[update_q.addr][update_q.member] <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (update_q.valid && update_q.write) shadow_q[update_q.addr][update_q.member] <= new_entry;
  end

  for (genvar member = 0; member < Members; member++) begin : gen_member_checks
    // verilog_format: off
    forwarded_entry_current :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      !abort_i && update_q.valid && known_q[update_q.addr][member] |->
        read_word[member*EntryWidth+:EntryWidth] == shadow_q[update_q.addr][member]);
    // verilog_format: on
  end

  // The entry added to is the one in the latest word
  // verilog_format: off
  entry_from_word :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    update_q.valid |->
      old_entry == (update_q.add ? field(read_word, update_q.member) : '0));
  // verilog_format: on

  // Added-to entries have been written since the last abort
  added_entry_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !abort_i && update_q.valid && update_q.add |-> known_q[update_q.addr][update_q.member]);

  entry_no_overflow :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !abort_i && update_q.valid && update_q.add |->
      32'(old_entry) + 32'(update_q.sad) < 2 ** EntryWidth);

  // Nothing is left in flight after a cycle of abort
  abort_empties_bank :
  assert property (@(posedge clk_i) disable iff (!rst_ni) abort_i |=> !busy_o);
  /* verilator lint_on SYNCASYNCNET */
`endif

endmodule
