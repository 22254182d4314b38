// ============================================================================
// tb_sink.sv : link serializer model on the coded output
// ============================================================================

module tb_sink
  import tb_pkg::*;
  import pag_model_dpi::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic [31:0] m_axis_tdata,
    input  logic        m_axis_tlast,
    input  logic        m_axis_tvalid,
    output logic        m_axis_tready
);

  // --------------------------------------------------------------------------
  // Ready policy
  // --------------------------------------------------------------------------
  ready_e mode          = READY_ALWAYS;
  int     ready_percent = 50;
  int     burst_low     = 400;
  int     burst_high    = 200;
  int     burst_left    = 0;
  bit     burst_state   = 1'b1;

  // --------------------------------------------------------------------------
  // Packets and statistics
  // --------------------------------------------------------------------------
  bit          deliver         = 1'b1;  // pass words to the model
  bit          in_packet       = 1'b0;
  int          packet_index    = 0;
  bit          drop_next       = 1'b0;
  bit          dropping        = 1'b0;
  longint      packets         = 0;
  longint      idle_words      = 0;
  longint      packet_words    = 0;
  longint      dropped_packets = 0;
  int          model_rejects   = 0;
  int          protocol_errors = 0;
  int          sequence_numbers[$];
  bit          record          = 1'b0;
  int unsigned recorded[$];
  longint      last_packet_cycle = 0;
  longint      cycle           = 0;

  logic        held_valid      = 1'b0;
  logic [31:0] held_data       = '0;
  logic        held_last       = 1'b0;

  initial m_axis_tready = 1'b1;

  task automatic clear_stats();
    packets         = 0;
    idle_words      = 0;
    packet_words    = 0;
    dropped_packets = 0;
    sequence_numbers.delete();
  endtask

  function automatic void protocol_error(input string text);
    protocol_errors++;
`ifdef VERILATOR
    $display("%%Error: sink: %s", text);
`else
    $error("sink: %s", text);
`endif
  endfunction

  // --------------------------------------------------------------------------
  // Ready generation
  // --------------------------------------------------------------------------
  always @(posedge clk) begin
    cycle <= cycle + 1;
    case (mode)
      READY_ALWAYS: m_axis_tready <= 1'b1;
      READY_HOLD:   m_axis_tready <= 1'b0;
      READY_RANDOM: m_axis_tready <= ($urandom_range(99) < ready_percent);
      default: begin
        if (burst_left <= 0) begin
          burst_state = !burst_state;
          burst_left  = burst_state ? $urandom_range(burst_high, 1) : $urandom_range(burst_low, 1);
        end
        burst_left--;
        m_axis_tready <= burst_state;
      end
    endcase
  end

  // --------------------------------------------------------------------------
  // Word monitor
  // --------------------------------------------------------------------------
  task automatic take_word(input bit [31:0] word);
    int code;
    if (!deliver) return;
    code = pm_out_word(word);
    if (code != PM_OK) begin
      model_rejects++;
      if (model_rejects <= 10) begin
        $display("sink: model rejected word %08h (packet %0d word %0d) with code %0d: %s",
                 word, packets, packet_index, code, pm_error_text(pm_errors() - 1));
      end
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_packet    = 1'b0;
      packet_index = 0;
      dropping     = 1'b0;
      held_valid   = 1'b0;
    end else begin
      // held word must not change
      if (held_valid) begin
        if (m_axis_tvalid !== 1'b1) protocol_error("m_axis_tvalid dropped before the word was accepted");
        else if (m_axis_tdata !== held_data || m_axis_tlast !== held_last)
          protocol_error($sformatf("word changed from %08h to %08h before it was accepted",
                                   held_data, m_axis_tdata));
      end
      held_valid = (m_axis_tvalid === 1'b1) && (m_axis_tready !== 1'b1);
      held_data  = m_axis_tdata;
      held_last  = m_axis_tlast;

      if (m_axis_tvalid === 1'b1 && m_axis_tready === 1'b1) begin
        if ($isunknown({m_axis_tdata, m_axis_tlast}))
          protocol_error($sformatf("unknown bits in accepted word %08h", m_axis_tdata));
        if (!in_packet && m_axis_tdata == IDLE_WORD && !m_axis_tlast) begin
          idle_words++;
          take_word(m_axis_tdata);
        end else begin
          if (!in_packet) begin
            in_packet    = 1'b1;
            packet_index = 0;
            sequence_numbers.push_back(int'(m_axis_tdata[15:0]));
            if (drop_next) begin
              dropping  = 1'b1;
              drop_next = 1'b0;
            end
          end
          if (m_axis_tlast !== (packet_index == PACKET_WORDS - 1))
            protocol_error($sformatf("m_axis_tlast %0b on packet word %0d", m_axis_tlast, packet_index));
          if (record) recorded.push_back(m_axis_tdata);
          packet_words++;
          if (!dropping) take_word(m_axis_tdata);
          packet_index++;
          if (m_axis_tlast || packet_index == PACKET_WORDS) begin
            in_packet = 1'b0;
            packets++;
            last_packet_cycle = cycle;
            if (dropping) begin
              dropping = 1'b0;
              dropped_packets++;
              if (deliver) pm_out_dropped_packet();
            end
          end
        end
      end
    end
  end

endmodule
