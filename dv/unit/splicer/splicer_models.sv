// Transaction objects shared by the splicer testbench models.
package splicer_models;

  // One event of a stream, as the ingress holds it.
  class splice_event;
    int dest;
    int length;
    int payload_size;  // latched at event start
    bit truncated;
    bit error;
    int arrived;  // bytes staged so far
    int sent;  // bytes already cut
    byte unsigned data[];
  endclass

  // One cut fragment: what the ingress sends and what the frame must carry.
  class fragment;
    int stream;
    int dest;
    int event_number;
    int offset;
    int length;
    int payload_size;
    bit first;
    bit last;
    bit truncated;
    bit error;
    int shift;
    int words;
    int emit_cycle;  // first cycle the descriptor may be shown
    bit emitted;
    int seen_cycle;  // cycle the descriptor was shown
    int word_index;
    logic [255:0] word[];
    byte unsigned payload[];
  endclass

  // A slot or sequence request waiting for its response.
  class pending_response;
    int dest;
    int slot;
    int due;
  endclass

  // A granted slot and sequence number.
  class reservation;
    int dest;
    int slot;
    int seq;
    int epoch;
    int pos;
  endclass

  // The fields a frame record carries.
  class frame_record;
    int dest;
    int seq;
    int slot;
    int length;
  endclass

  // RFC 1071 sum of big-endian 16-bit words, odd byte padded with zero.
  function automatic int unsigned ones_sum(byte unsigned bytes[]);
    int unsigned sum = 0;
    for (int i = 0; i < bytes.size(); i += 2) begin
      sum += {bytes[i], (i + 1 < bytes.size()) ? bytes[i+1] : 8'h00};
    end
    while (sum >> 16 != 0) begin
      sum = (sum & 32'hffff) + (sum >> 16);
    end
    return sum;
  endfunction

endpackage
