// one primitive's bit through the WCB
module wcb_formal (
    input wire         clk,
    input wire         fe_abort,
    input wire         rec_valid,
    input wire         rec_kind,
    input wire         rec_buffer,
    input wire [  8:0] rec_id,
    input wire [  8:0] rec_block,
    input wire [  7:0] rec_tiles,
    input wire         victim_ready,
    input wire         read_valid,
    input wire [  5:0] read_entry,
    input wire         fill_req_ready,
    input wire         fill_wr_valid,
    input wire [  5:0] fill_wr_entry,
    input wire         fill_wr_half,
    input wire [255:0] fill_wr_bits,
    input wire         fill_clear_valid,
    input wire [  5:0] fill_clear_entry,
    input wire         evict_idle,
    input wire         fill_idle
);

  localparam ENTRIES = 64;
  localparam [0:0] BLOCK_RECORD = 1'b0;

  reg  started = 1'b0;
  wire rst_n = started;

  always @(posedge clk) begin
    started <= 1'b1;
  end

  wire rec_ready;
  wire victim_valid;
  wire [5:0] victim_entry;
  wire [511:0] read_data;

  chd_mask_wcb #(
      .TILE_SIZE      (32),
      .PASS_PRIMS     (512),
      .SAMPLES        (4),
      .QUADS_PER_CLOCK(2)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .fe_abort         (fe_abort),
      .rec_valid        (rec_valid),
      .rec_ready        (rec_ready),
      .rec_kind         (rec_kind),
      .rec_buffer       (rec_buffer),
      .rec_id           (rec_id),
      .rec_block        (rec_block),
      .rec_tiles        (rec_tiles),
      .victim_valid     (victim_valid),
      .victim_ready     (victim_ready),
      .victim_entry     (victim_entry),
      .victim_block     (),
      .victim_group     (),
      .victim_buffer    (),
      .read_valid       (read_valid),
      .read_entry       (read_entry),
      .read_data        (read_data),
      .fill_req_valid   (),
      .fill_req_ready   (fill_req_ready),
      .fill_req_entry   (),
      .fill_req_block   (),
      .fill_req_group   (),
      .fill_req_buffer  (),
      .fill_req_wait    (),
      .fill_wr_valid    (fill_wr_valid),
      .fill_wr_ready    (),
      .fill_wr_entry    (fill_wr_entry),
      .fill_wr_half     (fill_wr_half),
      .fill_wr_bits     (fill_wr_bits),
      .fill_clear_valid (fill_clear_valid),
      .fill_clear_entry (fill_clear_entry),
      .evict_idle       (evict_idle),
      .fill_idle        (fill_idle),
      .flush_done_valid (),
      .flush_done_buffer(),
      .wcb_quiet        ()
  );

  // the probed primitive, block, tile and buffer, fixed for the whole trace
  reg       probe_buffer;
  reg [8:0] probe_id;
  reg [8:0] probe_block;
  reg [2:0] probe_tile;

  always @(posedge clk) begin
    probe_buffer <= probe_buffer;
    probe_id     <= probe_id;
    probe_block  <= probe_block;
    probe_tile   <= probe_tile;
  end

  wire [8:0] probe_column = {probe_tile, probe_id[5:0]};
  wire [12:0] probe_key = {probe_buffer, probe_id[8:6], probe_block};

  wire [ENTRIES-1:0] stored = dut.u_data.stored;
  wire rec_fire = rec_valid & rec_ready & ~fe_abort;
  wire probe_record = rec_fire && rec_kind == BLOCK_RECORD && rec_buffer == probe_buffer &&
      rec_id == probe_id && rec_block == probe_block && rec_tiles[probe_tile];
  wire fill_write = fill_wr_valid & ~dut.l2_valid;
  wire fill_probe = fill_write && (fill_wr_half == probe_column[8]) && fill_wr_bits[probe_column[7:0]];
  wire victim_fire = victim_valid & victim_ready;

  // environment of the binner, the evict unit and the fill unit
  reg [8:0] last_id;
  reg probe_sent;
  reg probe_stored;
  reg [ENTRIES-1:0] handed;
  reg probe_l1;
  reg probe_l2;
  reg owner_valid;
  reg [5:0] owner;

  always @(*) begin
    assume (dut.u_data.column == probe_column);
    if (rec_valid) begin
      if (rec_kind == BLOCK_RECORD) assume (rec_tiles != 8'd0 && rec_id >= last_id);
      if (probe_sent)
        assume (!(rec_kind == BLOCK_RECORD && rec_buffer == probe_buffer &&
                                rec_id == probe_id && rec_block == probe_block &&
                                rec_tiles[probe_tile]));
    end
    if (read_valid) assume (handed[read_entry] && !fe_abort);
    if (fill_wr_valid) assume (dut.entry_filling[fill_wr_entry] && dut.entry_valid[fill_wr_entry]);
    if (fill_clear_valid) assume (dut.entry_filling[fill_clear_entry]);
    if (fill_probe && dut.entry_key[fill_wr_entry] == probe_key) begin
      assume (probe_stored && !owner_valid);
    end
  end

  // where the probed bit is: in the pipeline, in an entry, or written out
  reg owner_read;
  reg [12:0] l2_key;

  always @(posedge clk) begin
    if (dut.l1_resolve) l2_key <= dut.l1_key;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_id <= 9'd0;
      probe_sent <= 1'b0;
      probe_stored <= 1'b0;
      handed <= {ENTRIES{1'b0}};
      probe_l1 <= 1'b0;
      probe_l2 <= 1'b0;
      owner_valid <= 1'b0;
      owner_read <= 1'b0;
    end else if (fe_abort) begin
      last_id <= 9'd0;
      probe_sent <= 1'b0;
      probe_stored <= 1'b0;
      handed <= {ENTRIES{1'b0}};
      probe_l1 <= 1'b0;
      probe_l2 <= 1'b0;
      owner_valid <= 1'b0;
      owner_read <= 1'b0;
    end else begin
      if (rec_fire) last_id <= (rec_kind == BLOCK_RECORD) ? rec_id : 9'd0;
      if (probe_record) probe_sent <= 1'b1;
      if (victim_fire) handed[victim_entry] <= 1'b1;
      if (read_valid) handed[read_entry] <= 1'b0;

      if (probe_record) probe_l1 <= 1'b1;
      else if (dut.l1_resolve) probe_l1 <= 1'b0;
      probe_l2 <= probe_l1 & dut.l1_resolve;
      if (probe_l2) begin
        owner_valid <= 1'b1;
        owner <= dut.l2_entry;
      end
      if (fill_probe && dut.entry_key[fill_wr_entry] == probe_key) begin
        owner_valid <= 1'b1;
        owner <= fill_wr_entry;
      end
      owner_read <= read_valid && owner_valid && read_entry == owner;
      if (read_valid && owner_valid && read_entry == owner) owner_valid <= 1'b0;
      if (owner_read) probe_stored <= 1'b1;
    end
  end

  always @(*) begin
    if (rst_n) begin
      // the record lands on a live entry of its segment
      if (probe_l2) begin
        assert (dut.l2_valid);
        assert (dut.entry_valid[dut.l2_entry] && !dut.entry_evicting[dut.l2_entry]);
        assert (dut.entry_key[dut.l2_entry] == probe_key);
      end

      // the entry holding the bit stays until its eviction reads it, and the read carries it
      if (owner_valid) assert (dut.entry_valid[owner] && stored[owner]);
      if (owner_read) assert (read_data[probe_column]);

      // no other entry of the segment holds the bit
      for (int e = 0; e < ENTRIES; e = e + 1) begin
        if (dut.entry_valid[e] && dut.entry_key[e] == probe_key && stored[e] &&
            !(dut.l2_valid && dut.l2_allocate && dut.l2_entry == e)) begin
          assert (owner_valid && owner == e);
        end
      end
    end
  end

  // inductive invariant over the pipeline, the victims and the entries of the segment.
  // The checks read the present state rather than the state sampled at the clock
  // edge, so an induction of length k assumes the invariant in all k states.
  wire l1_probe = dut.l1_block_rec && dut.l1_buffer == probe_buffer && dut.l1_id == probe_id &&
      dut.l1_block == probe_block && dut.l1_tiles[probe_tile];
  wire l2_probe = dut.l2_valid && l2_key == probe_key && dut.l2_bit == probe_id[5:0] &&
      dut.l2_tiles[probe_tile];
  wire [ENTRIES-1:0] matchable = dut.entry_valid & ~dut.entry_evicting;
  reg [ENTRIES-1:0] segment;

  always @(*) begin
    for (int e = 0; e < ENTRIES; e = e + 1) segment[e] = dut.entry_key[e] == probe_key;
  end

  always @(*) begin
    if (rst_n) begin
      assert (probe_l1 == l1_probe);
      assert (probe_l2 == l2_probe);
      if (probe_l1 || probe_l2 || owner_valid || owner_read || probe_stored) assert (probe_sent);
      if (owner_valid || owner_read || probe_stored) assert (!probe_l1 && !probe_l2);
      assert (!(probe_l1 && probe_l2) && !(owner_read && owner_valid));
      if (probe_stored) assert (!owner_valid || segment[owner]);

      // at most one open entry of the segment, a record in l1 hits only open entries of
      // its own segment, and a record of the probed segment knows its open entry
      assert (((matchable & segment) & ((matchable & segment) - 1'b1)) == {ENTRIES{1'b0}});
      if (dut.l1_block_rec) begin
        for (int e = 0; e < ENTRIES; e = e + 1) begin
          if (dut.l1_match[e]) assert (matchable[e] && dut.entry_key[e] == dut.l1_key);
          if (dut.l1_key == probe_key && matchable[e] && segment[e]) begin
            assert (dut.l1_forward ? dut.last_entry == e : dut.l1_match[e]);
          end
        end
        if (dut.l1_forward) begin
          assert (dut.l1_match == {ENTRIES{1'b0}});
          assert (matchable[dut.last_entry] && dut.entry_key[dut.last_entry] == dut.l1_key);
        end
      end

      // a data write lands on an open entry of its record's segment, and an allocation
      // never on the entry holding the bit
      if (dut.l2_valid) begin
        assert (matchable[dut.l2_entry] && dut.entry_key[dut.l2_entry] == l2_key);
        if (owner_valid && dut.l2_allocate) assert (dut.l2_entry != owner);
      end

      // victims are leaving entries, handed out once and read once
      if (dut.victim_valid) begin
        assert (dut.entry_valid[dut.victim_entry] && dut.entry_evicting[dut.victim_entry]);
        assert (!handed[dut.victim_entry]);
      end
      if (dut.proposal_valid && dut.choose) assert (!handed[dut.proposal]);
      for (int e = 0; e < ENTRIES; e = e + 1) begin
        if (handed[e]) assert (dut.entry_valid[e] && dut.entry_evicting[e]);
        if (handed[e] && dut.victim_valid) assert (dut.victim_entry != e);
        if (dut.entry_filling[e] && dut.entry_valid[e]) assert (!dut.entry_evicting[e]);
        if (!dut.entry_valid[e]) assert (!handed[e]);
      end
    end
  end

  reg aborted;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) aborted <= 1'b0;
    else if (fe_abort) aborted <= 1'b1;
  end

  always @(posedge clk) begin
    if (rst_n) begin
      cover (owner_read && aborted);
      cover (owner_read && probe_sent && dut.l1_flush);
    end
  end

endmodule
