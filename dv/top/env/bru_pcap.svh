// PCAP WRITER
// Classic pcap with nanosecond time stamps and Ethernet link type, one file
// per port. The MAC hands over frames without FCS.
class bru_pcap extends bru_frame_sink;
  int     fd    [4];
  longint frames[4];

  function new(string prefix);
    foreach (fd[p]) begin
      string name = $sformatf("%s_port%0d.pcap", prefix, p);
      fd[p] = $fopen(name, "wb");
      frames[p] = 0;
      if (fd[p] == 0) bru_log::error($sformatf("cannot open %s", name));
      else begin
        put32(fd[p], 32'ha1b2_3c4d);
        put16(fd[p], 2);
        put16(fd[p], 4);
        put32(fd[p], 0);
        put32(fd[p], 0);
        put32(fd[p], 65535);
        put32(fd[p], 1);
      end
    end
  endfunction

  // Little-endian, the byte order of the magic number above
  function void put16(int f, bit [15:0] v);
    $fwrite(f, "%c%c", v[7:0], v[15:8]);
  endfunction

  function void put32(int f, bit [31:0] v);
    $fwrite(f, "%c%c%c%c", v[7:0], v[15:8], v[23:16], v[31:24]);
  endfunction

  virtual function void frame_tx(int port, ref bytes_t f);
    longint ns = $time / 1000;
    if (fd[port] == 0) return;
    put32(fd[port], 32'(ns / 1000000000));
    put32(fd[port], 32'(ns % 1000000000));
    put32(fd[port], f.size());
    put32(fd[port], f.size());
    foreach (f[i]) $fwrite(fd[port], "%c", f[i]);
    frames[port]++;
  endfunction

  function void close();
    foreach (fd[p])
    if (fd[p] != 0) begin
      $fclose(fd[p]);
      fd[p] = 0;
    end
  endfunction
endclass
