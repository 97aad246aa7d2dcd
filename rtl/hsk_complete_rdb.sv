// Read-data buffer and R beat assembly.
// Eight one-port banks hold one 32-byte block slot of every read tag each, and rx writes them at
// frame slot index mod 8 and always wins the bank. Every bank is read on its own for the lanes a
// beat needs, starting in the cycle the beat is accepted, and three beats are gathered at once, so
// a beat that rx holds off one bank half finishes later without stopping the stream. Read data is
// kept by bank pair (banks p and p + 4) and rotated into the R lanes only as the beat leaves.
module hsk_complete_rdb
  import hsk_pkg::*;
  import hsk_complete_pkg::*;
#(
    parameter int unsigned NumRdTags = MaxRdTags,
    parameter int unsigned Entries   = 3
) (
    input  logic                           clk_i,
    input  logic                           rst_ni,
    // rx writes, bank b in element b
    input  rdb_wr_t    [SlotsPerBlock-1:0] rdb_wr_i,
    // beats from the sequencer
    input  logic                           beat_valid_i,
    output logic                           beat_ready_o,
    input  cpl_beat_t                      beat_i,
    // R beats to the fabric
    output logic                           r_valid_o,
    input  logic                           r_ready_i,
    output cpl_rbeat_t                     r_o
);

  localparam int unsigned Banks = SlotsPerBlock;
  localparam int unsigned Lanes = SlotsPerBeat;
  localparam int unsigned Pairs = Lanes;
  localparam int unsigned BankAddrW = $clog2(NumRdTags);
  localparam int unsigned EntryW = $clog2(Entries);
  localparam int unsigned CountW = $clog2(Entries + 1);

  // assembly entries, oldest at head_q
  logic [Entries-1:0] valid_q;
  cpl_beat_t beat_q[Entries];
  logic [Lanes-1:0] need_q[Entries];
  logic [Lanes-1:0] inflight_q[Entries];
  logic [Pairs-1:0][SlotW-1:0] data_q[Entries];
  logic [EntryW-1:0] head_q;
  logic [CountW-1:0] count_q;

  // bank traffic
  logic [Banks-1:0] rx_write;
  logic [Banks-1:0] bank_request[Entries];
  logic [Banks-1:0] bank_grant[Entries];
  logic [Lanes-1:0] lane_issue[Entries];
  logic [SlotIdxW-1:0] lane_bank[Entries][Lanes];
  logic [Pairs-1:0] pair_inflight[Entries];
  logic [Pairs-1:0] pair_high[Entries];
  logic [Pairs-1:0][SlotW-1:0] pair_rdata[Entries];
  logic [Lanes-1:0] new_need;
  logic [SlotIdxW-1:0] new_lane_bank[Lanes];
  logic [Banks-1:0] new_request;
  logic [Banks-1:0] new_grant;
  logic [Lanes-1:0] new_issue;
  logic [Banks-1:0][SlotW-1:0] bank_rdata;
  logic [Banks-1:0][RdTagW-1:0] read_tag;
  logic [Banks-1:0] bank_read;

  // leaving and arriving
  logic out_ready;
  logic head_leave;
  logic push;
  logic [EntryW-1:0] tail;
  logic head_valid;
  logic [Lanes-1:0] head_need;
  cpl_beat_t head_beat;
  logic [SlotIdxW-1:0] head_lane_bank[Lanes];
  logic [Pairs-1:0][SlotW-1:0] head_pairs;
  logic [Lanes-1:0][SlotW-1:0] head_lanes;
  logic [DataW-1:0] out_mask;
  cpl_rbeat_t out_beat;
  logic [1:0] unused_out_count;

  function automatic logic [EntryW-1:0] entry_after(input logic [EntryW-1:0] entry,
                                                    input int unsigned steps);
    int unsigned sum;
    sum = int'(entry) + steps;
    return EntryW'((sum >= Entries) ? sum - Entries : sum);
  endfunction

  // bank of each lane of each entry
  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      for (int unsigned j = 0; j < Lanes; j++) begin
        lane_bank[e][j] = {beat_q[e].line, LaneIdxW'(j)} + beat_q[e].rot;
      end
    end
  end

  // Bank pairs
  // The four lanes of a beat read four consecutive banks mod 8, so they use exactly one bank of
  // every pair. Each pair's read data therefore needs a 2:1 choice of half, and every bank output
  // fans out to one pair register per entry and the head bypass, never to all the lanes.
  always_comb begin
    for (int unsigned e = 0; e < Entries; e++) begin
      pair_inflight[e] = '0;
      pair_high[e] = '0;
      for (int unsigned j = 0; j < Lanes; j++) begin
        pair_inflight[e][lane_bank[e][j][LaneIdxW-1:0]] = inflight_q[e][j];
        pair_high[e][lane_bank[e][j][LaneIdxW-1:0]] = lane_bank[e][j][SlotIdxW-1];
      end
      for (int unsigned p = 0; p < Pairs; p++) begin
        pair_rdata[e][p] = pair_high[e][p] ? bank_rdata[p+Pairs] : bank_rdata[p];
      end
    end
  end

  // lanes and banks of the arriving beat
  always_comb begin
    new_request = '0;
    for (int unsigned j = 0; j < Lanes; j++) begin
      new_need[j] = beat_i.data_ok && (LaneIdxW'(j) >= beat_i.byte_lo[LineByteW-1-:LaneIdxW])
          && (LaneIdxW'(j) <= beat_i.byte_hi[LineByteW-1-:LaneIdxW]);
      new_lane_bank[j] = {beat_i.line, LaneIdxW'(j)} + beat_i.rot;
      if (push && new_need[j]) new_request[new_lane_bank[j]] = 1'b1;
    end
  end

  // Banks go to the oldest beat first, and rx writes beat every read.
  always_comb begin
    logic [ Banks-1:0] blocked;
    logic [EntryW-1:0] entry;
    for (int unsigned b = 0; b < Banks; b++) rx_write[b] = rdb_wr_i[b].valid;
    for (int unsigned e = 0; e < Entries; e++) begin
      bank_request[e] = '0;
      for (int unsigned j = 0; j < Lanes; j++) begin
        if (valid_q[e] && need_q[e][j]) bank_request[e][lane_bank[e][j]] = 1'b1;
      end
    end
    blocked = rx_write;
    for (int unsigned e = 0; e < Entries; e++) bank_grant[e] = '0;
    for (int unsigned k = 0; k < Entries; k++) begin
      entry = entry_after(head_q, k);
      for (int unsigned e = 0; e < Entries; e++) begin
        if (entry == EntryW'(e)) begin
          bank_grant[e] = bank_request[e] & ~blocked;
          blocked = blocked | bank_request[e];
        end
      end
    end
    new_grant = new_request & ~blocked;
    for (int unsigned e = 0; e < Entries; e++) begin
      for (int unsigned j = 0; j < Lanes; j++) begin
        lane_issue[e][j] = need_q[e][j] && bank_grant[e][lane_bank[e][j]];
      end
    end
    for (int unsigned j = 0; j < Lanes; j++) begin
      new_issue[j] = new_need[j] && push && new_grant[new_lane_bank[j]];
    end
  end

  // read address of each bank
  always_comb begin
    bank_read = new_grant;
    for (int unsigned b = 0; b < Banks; b++) begin
      read_tag[b] = beat_i.rtag;
      for (int unsigned e = 0; e < Entries; e++) begin
        if (bank_grant[e][b]) read_tag[b] = beat_q[e].rtag;
        bank_read[b] = bank_read[b] || bank_grant[e][b];
      end
    end
  end

  // banks
  for (genvar b = 0; b < Banks; b++) begin : g_bank
    hsk_ram_1p #(
        .Depth(NumRdTags),
        .Width(SlotW)
    ) u_bank (
        .clk_i,
        .req_i  (rx_write[b] || bank_read[b]),
        .we_i   (rx_write[b]),
        .addr_i (rx_write[b] ? BankAddrW'(rdb_wr_i[b].rtag) : BankAddrW'(read_tag[b])),
        .wdata_i(rdb_wr_i[b].data),
        .rdata_o(bank_rdata[b])
    );
  end

  // head entry
  always_comb begin
    head_valid = 1'b0;
    head_need  = '0;
    head_beat  = '0;
    for (int unsigned j = 0; j < Lanes; j++) head_lane_bank[j] = '0;
    for (int unsigned p = 0; p < Pairs; p++) head_pairs[p] = '0;
    for (int unsigned e = 0; e < Entries; e++) begin
      if (head_q == EntryW'(e)) begin
        head_valid = valid_q[e];
        head_need  = need_q[e];
        head_beat  = beat_q[e];
        for (int unsigned j = 0; j < Lanes; j++) head_lane_bank[j] = lane_bank[e][j];
        for (int unsigned p = 0; p < Pairs; p++) begin
          head_pairs[p] = pair_inflight[e][p] ? pair_rdata[e][p] : data_q[e][p];
        end
      end
    end
  end

  // rotation into the R lanes
  always_comb begin
    for (int unsigned j = 0; j < Lanes; j++) begin
      head_lanes[j] = head_pairs[head_lane_bank[j][LaneIdxW-1:0]];
    end
  end

  // The head leaves in the cycle its last reads return, taking them straight from the banks.
  assign head_leave = head_valid && (head_need == '0) && out_ready;

  always_comb begin
    for (int unsigned i = 0; i < StrbW; i++) begin
      out_mask[i*8+:8] = {8{head_beat.data_ok && (LineByteW'(i) >= head_beat.byte_lo)
                         && (LineByteW'(i) <= head_beat.byte_hi)}};
    end
    out_beat.rtag = head_beat.rtag;
    out_beat.id   = head_beat.id;
    out_beat.data = head_lanes & out_mask;
    out_beat.resp = head_beat.resp;
    out_beat.last = head_beat.last;
  end

  // The head's lanes and banks were used when its reads were issued.
  logic unused_head;
  assign unused_head = ^{head_beat.line, head_beat.rot};

  // A new beat takes the next free entry, or the head's entry as it leaves.
  assign beat_ready_o = (count_q != CountW'(Entries)) || head_leave;
  assign push = beat_valid_i && beat_ready_o;
  assign tail = entry_after(head_q, int'(count_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      head_q  <= '0;
      count_q <= '0;
      for (int unsigned e = 0; e < Entries; e++) begin
        beat_q[e] <= '0;
        need_q[e] <= '0;
        inflight_q[e] <= '0;
      end
    end else begin
      for (int unsigned e = 0; e < Entries; e++) begin
        need_q[e] <= need_q[e] & ~lane_issue[e];
        inflight_q[e] <= lane_issue[e];
      end
      for (int unsigned e = 0; e < Entries; e++) begin
        if (head_leave && head_q == EntryW'(e)) valid_q[e] <= 1'b0;
        if (push && tail == EntryW'(e)) begin
          valid_q[e] <= 1'b1;
          beat_q[e] <= beat_i;
          need_q[e] <= new_need & ~new_issue;
          inflight_q[e] <= new_issue;
        end
      end
      if (head_leave) head_q <= entry_after(head_q, 1);
      count_q <= count_q + CountW'(push) - CountW'(head_leave);
    end
  end

  // gathered data, by bank pair
  always_ff @(posedge clk_i) begin
    for (int unsigned e = 0; e < Entries; e++) begin
      for (int unsigned p = 0; p < Pairs; p++) begin
        if (pair_inflight[e][p]) data_q[e][p] <= pair_rdata[e][p];
      end
    end
  end

  // R output
  hsk_fifo #(
      .data_t(cpl_rbeat_t),
      .Depth (2)
  ) u_r_out (
      .clk_i,
      .rst_ni,
      .push_valid_i(head_leave),
      .push_ready_o(out_ready),
      .push_data_i (out_beat),
      .pop_valid_o (r_valid_o),
      .pop_ready_i (r_ready_i),
      .pop_data_o  (r_o),
      .count_o     (unused_out_count)
  );

  if (Banks != 2 * Lanes) begin : gen_pair_check
    $error("hsk_complete_rdb: the bank pairs need twice as many banks as R lanes");
  end

`ifndef SYNTHESIS
  a_rx_banks_limit :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      rx_write
  ) <= int'(SlotsPerBeat));
  a_grants_clear_of_rx :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (bank_read & rx_write) == '0);
  a_count_matches :
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(valid_q) == int'(count_q));
  a_push_into_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      push |-> int'(tail) < Entries && (!valid_q[tail] || (head_leave && tail == head_q)));
  a_r_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      r_valid_o && !r_ready_i |=> r_valid_o && $stable(
      r_o
  ));

  for (genvar e = 0; e < Entries; e++) begin : g_entry_checks
    a_one_read_per_pair :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
        pair_inflight[e]
    ) == $countones(
        inflight_q[e]
    ));
  end
`endif

endmodule
