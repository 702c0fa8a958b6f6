// =============================================================================
// bpdc_tx_transport_sva.sv : retransmit entry after its ack, bound for simulation
// =============================================================================

// An ack can wait behind four queued packets of at most 25 cycles each
// before the engine applies it, so the limit covers five packets.
module bpdc_tx_transport_sva
  import bpdc_pkg::*;
#(
    parameter int unsigned AckLimit = 128
) (
    input logic                                     clk_i,
    input logic                                     rst_n_i,
    input bpdc_cfg_dest_t  [NumDest-1:0]            cfg_dest_i,
    input logic                                     seq_gnt_o,
    input bpdc_seq_req_t                            seq_req_i,
    input bpdc_seq_rsp_t                            seq_rsp_o,
    input logic                                     seq_skip_o,
    input logic            [NumDest-1:0]            app_valid_i,
    input logic            [NumDest-1:0][     10:0] app_word_i,
    input logic            [NumDest-1:0][DataW-1:0] app_data_i,
    input logic            [NumDest-1:0]            app_done_valid_i,
    input logic            [NumDest-1:0]            app_done_cancel_i,
    input logic                                     take_valid_i,
    input logic            [  DestW-1:0]            take_dest_i,
    input logic                                     rd_valid_o,
    input logic            [  DataW-1:0]            rd_data_o,
    input logic                                     rd_last_o,
    input logic                                     rd_cut_o,
    input logic                                     rd_ready_i,
    input logic                                     rxc_valid_i,
    input logic                                     rxc_ready_o,
    input bpdc_rx_pkt_t                             rxc_pkt_i
);

  // ===========================================================================
  // Shadow of the stored entries
  // ===========================================================================

  typedef struct {
    logic [31:0]      epoch;
    logic [31:0]      seq;
    logic [DataW-1:0] words[int];
    bit               sent;
    longint           freed;
  } entry_t;

  entry_t   filling[NumDest];
  bit       is_filling[NumDest];
  entry_t   stored[NumDest][$];
  longint   cycle;
  bit       reading;
  int       read_dest;
  int       read_count;
  longint   take_cycle;
  bit       read_match[int];
  bit       stale_read;
  logic [DataW-1:0] read_words[$];

  function automatic bit names(bpdc_thdr_t hdr, logic [31:0] seq);
    if (seq == hdr.ack_high) return 1'b1;
    for (int r = 0; r < NumRanges; r++) begin
      if (hdr.ranges[r].length != 0
          && 32'(hdr.ack_high - seq) >= 32'(hdr.ranges[r].offset)
          && 32'(hdr.ack_high - seq) < 32'(hdr.ranges[r].offset) + 32'(hdr.ranges[r].length))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // A read is stale when every stored entry with its words was freed by an
  // ack more than AckLimit cycles before the read was taken. The read
  // itself can stall for as long as the MAC holds it back.
  always_ff @(posedge clk_i or negedge rst_n_i) begin
    if (!rst_n_i) begin
      cycle      <= 0;
      reading    <= 1'b0;
      stale_read <= 1'b0;
      for (int d = 0; d < NumDest; d++) begin
        stored[d].delete();
        is_filling[d] = 1'b0;
      end
    end else begin
      cycle      <= cycle + 1;
      stale_read <= 1'b0;

      if (seq_gnt_o && seq_req_i.settled && !seq_skip_o) begin
        filling[seq_req_i.dest].epoch = seq_rsp_o.epoch;
        filling[seq_req_i.dest].seq   = seq_rsp_o.seq;
        filling[seq_req_i.dest].words.delete();
        filling[seq_req_i.dest].sent  = 1'b0;
        filling[seq_req_i.dest].freed = -1;
        is_filling[seq_req_i.dest]    = 1'b1;
      end
      for (int d = 0; d < NumDest; d++) begin
        if (app_valid_i[d] && is_filling[d]) filling[d].words[int'(app_word_i[d])] = app_data_i[d];
        if (app_done_valid_i[d] && is_filling[d]) begin
          if (!app_done_cancel_i[d]) stored[d].push_back(filling[d]);
          is_filling[d] = 1'b0;
          while (stored[d].size() > 4096) void'(stored[d].pop_front());
        end
      end

      if (rxc_valid_i && rxc_ready_o && rxc_pkt_i.hdr.ptype == PTYPE_ACK) begin
        for (int d = 0; d < NumDest; d++) begin
          if (cfg_dest_i[d].enable && rxc_pkt_i.hdr.stream == cfg_dest_i[d].settled_stream) begin
            foreach (stored[d][k]) begin
              if (stored[d][k].sent && stored[d][k].freed < 0
                  && stored[d][k].epoch == rxc_pkt_i.hdr.ack_epoch
                  && names(rxc_pkt_i.hdr, stored[d][k].seq))
                stored[d][k].freed = cycle;
            end
          end
        end
      end

      if (take_valid_i) begin
        reading    <= 1'b1;
        take_cycle = cycle;
        read_dest  = int'(take_dest_i);
        read_count = 0;
        read_words.delete();
        read_match.delete();
        foreach (stored[read_dest][k]) read_match[k] = 1'b1;
      end
      // A cut read sends nothing
      if (rd_valid_o && rd_ready_i && reading && rd_cut_o) begin
        reading <= 1'b0;
      end else if (rd_valid_o && rd_ready_i && reading) begin
        foreach (stored[read_dest][k]) begin
          if (read_match.exists(k) && stored[read_dest][k].words.exists(read_count)
              && stored[read_dest][k].words[read_count] !== rd_data_o)
            read_match.delete(k);
        end
        read_count++;
        if (rd_last_o) begin
          bit live_candidate;
          bit any_candidate;
          reading        <= 1'b0;
          live_candidate = 1'b0;
          any_candidate  = 1'b0;
          foreach (read_match[k]) begin
            any_candidate = 1'b1;
            if (stored[read_dest][k].freed < 0
                || take_cycle <= stored[read_dest][k].freed + AckLimit)
              live_candidate = 1'b1;
            stored[read_dest][k].sent = 1'b1;
          end
          stale_read <= any_candidate && !live_candidate;
        end
      end
    end
  end

  // ===========================================================================
  // Property
  // ===========================================================================

  a_never_sent_after_ack :
  assert property (@(posedge clk_i) disable iff (!rst_n_i) !stale_read)
  else $error("%m: a_never_sent_after_ack");

endmodule

bind bpdc_tx_transport bpdc_tx_transport_sva u_retx_sva (
    .clk_i            (clk_i),
    .rst_n_i          (rst_n_i),
    .cfg_dest_i       (cfg_dest_i),
    .seq_gnt_o        (seq_gnt_o),
    .seq_req_i        (seq_req_i),
    .seq_rsp_o        (seq_rsp_o),
    .seq_skip_o       (seq_skip_o),
    .app_valid_i      (app_valid_i),
    .app_word_i       (app_word_i),
    .app_data_i       (app_data_i),
    .app_done_valid_i (app_done_valid_i),
    .app_done_cancel_i(app_done_cancel_i),
    .take_valid_i     (take_valid_i),
    .take_dest_i      (take_dest_i),
    .rd_valid_o       (rd_valid_o),
    .rd_data_o        (rd_data_o),
    .rd_last_o        (rd_last_o),
    .rd_cut_o         (rd_cut_o),
    .rd_ready_i       (rd_ready_i),
    .rxc_valid_i      (rxc_valid_i),
    .rxc_ready_o      (rxc_ready_o),
    .rxc_pkt_i        (rxc_pkt_i)
);
