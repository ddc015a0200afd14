#!/usr/bin/env bash
# Check the Ethernet, IPv4 and UDP headers and both checksums of every frame
# in the pcap files of a test with tshark. Usage: pcap_check.sh PREFIX|FILE...
set -u
if ! command -v tshark >/dev/null 2>&1; then
  echo "pcap_check: tshark not found" >&2
  exit 2
fi
files=()
for arg in "$@"; do
  if [ -f "$arg" ]; then
    files+=("$arg")
  else
    for f in "$arg"_port*.pcap; do
      [ -f "$f" ] && files+=("$f")
    done
  fi
done
if [ "${#files[@]}" -eq 0 ]; then
  echo "pcap_check: no pcap file for $*" >&2
  exit 2
fi
status=0
for f in "${files[@]}"; do
  if ! out=$(tshark -r "$f" --only-protocols eth,ethertype,ip,udp,arp,data \
      -o ip.check_checksum:TRUE -o udp.check_checksum:TRUE \
      -T fields -E separator=, -E occurrence=a \
      -e frame.number -e frame.len -e eth.type -e ip.version -e ip.hdr_len -e ip.len \
      -e ip.flags.df -e ip.flags.mf -e ip.frag_offset -e ip.ttl -e ip.proto -e ip.checksum.status \
      -e udp.length -e udp.checksum.status -e arp.opcode -e _ws.malformed 2>/dev/null); then
    echo "pcap_check: tshark cannot read $f" >&2
    status=1
    continue
  fi
  # The awk script fails on the first line that is not a well-formed frame
  if ! printf '%s\n' "$out" | awk -F, -v file="$f" '
    NF == 0 || $0 == "" { next }
    {
      n++
      bad = ""
      if (NF != 16) bad = "unparsed line"
      else if ($16 != "") bad = "malformed"
      else if ($3 == "0x0806") { if ($2 != 60 || $15 == "") bad = "ARP frame" }
      else if ($3 != "0x0800") bad = "EtherType " $3
      else if ($4 != 4 || $5 != 20) bad = "IPv4 version or header length"
      else if ($6 != $2 - 14) bad = "IPv4 total length"
      else if ($7 != "True" && $7 != 1) bad = "DF clear"
      else if (($8 != "False" && $8 != 0) || $9 != 0) bad = "fragmented"
      else if ($10 != 64 || $11 != 17) bad = "TTL or protocol"
      else if ($12 != 1) bad = "IPv4 checksum"
      else if ($13 != $6 - 20) bad = "UDP length"
      else if ($14 != 1) bad = "UDP checksum"
      if (bad != "") { printf "pcap_check: %s frame %s: %s: %s\n", file, $1, bad, $0; fails++ }
    }
    END {
      printf "pcap_check: %s: %d frames, %d bad\n", file, n, fails
      exit fails != 0
    }'; then
    status=1
  fi
done
exit $status
