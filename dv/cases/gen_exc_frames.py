#!/usr/bin/env python3
"""Writes exc_frames.svh: frames for the exception-path testbench, built with scapy.

Each frame is labelled with the outcome that the interface specification gives
for it (Frames that the block does not terminate), decided here from how the
frame was built, never from the RTL. Run from this folder:

    python3 gen_exc_frames.py > exc_frames.svh
"""

import socket
import struct

from scapy.all import (
    ARP,
    ICMP,
    IP,
    TCP,
    UDP,
    Dot1AD,
    Dot1Q,
    Ether,
    ICMPv6EchoRequest,
    ICMPv6ND_NA,
    ICMPv6ND_NS,
    ICMPv6PacketTooBig,
    IPerror,
    IPerror6,
    IPv6,
    IPv6ExtHdrDestOpt,
    IPv6ExtHdrFragment,
    IPv6ExtHdrHopByHop,
    IPv6ExtHdrRouting,
    Raw,
    TCPerror,
    GRE,
)
from scapy.layers.inet import in4_chksum
from scapy.layers.inet6 import in6_chksum

LOCAL_MAC = "02:00:00:00:aa:01"
PEER_MAC = "02:00:00:00:bb:02"
LOCAL_IP4 = "10.0.0.1"
PEER_IP4 = "10.0.0.2"
LOCAL_IP6 = "fd00::1"
PEER_IP6 = "fd00::2"

# Reason codes
ARP_R, ICMP_R, NON_TCP, NOT_LOCAL, FRAGMENT, V6_EXT = 1, 2, 3, 4, 5, 6
BAD_ETH, BAD_IP, BAD_IP_CSUM, BAD_TCP, OTHER_TYPE = 7, 8, 9, 10, 11

cases = []


def pad(frame, size=60):
    data = bytes(frame)
    return data + bytes(max(0, size - len(data)))


def exc(name, frame, reason, size=60):
    cases.append((name, "exc", reason, pad(frame, size), None))


def seg(name, frame, opts=(0, 0, 0, 0, 0, 0), outcome="seg"):
    cases.append((name, outcome, 0, pad(frame), opts))


def drop(name, data):
    cases.append((name, "drop", 0, bytes(data), None))


def eth(dst=LOCAL_MAC, src=PEER_MAC):
    return Ether(dst=dst, src=src)


def ip4(**fields):
    return IP(src=PEER_IP4, dst=LOCAL_IP4, **fields)


def ip6(**fields):
    return IPv6(src=PEER_IP6, dst=LOCAL_IP6, **fields)


def tcp(**fields):
    values = dict(sport=5000, dport=80, flags="A", seq=1000, ack=2000, window=512)
    values.update(fields)
    return TCP(**values)


def tcp_raw_options(option_bytes, v6=False, payload=b"", flags=0x10):
    """TCP bytes with the option bytes exactly as given and a valid checksum.

    scapy rewrites options that it parses, so the segment is kept as raw bytes.
    """
    assert len(option_bytes) % 4 == 0
    header = struct.pack("!HHIIBBHHH", 5000, 80, 1000, 2000, (5 + len(option_bytes) // 4) << 4,
                         flags, 512, 0, 0)
    segment = header + option_bytes + payload
    if v6:
        checksum = in6_chksum(6, IPv6(src=PEER_IP6, dst=LOCAL_IP6), segment)
    else:
        checksum = in4_chksum(6, IP(src=PEER_IP4, dst=LOCAL_IP4), segment)
    return Raw(segment[:16] + struct.pack("!H", checksum) + segment[18:])


def ip4_with_options(option_bytes, payload):
    """An IPv4 header carrying the given option bytes, with its lengths and checksum."""
    body = bytes(payload)
    header = struct.pack("!BBHHHBBH4s4s", 0x40 | (5 + len(option_bytes) // 4), 0,
                         20 + len(option_bytes) + len(body), 1, 0, 64, 6, 0,
                         socket.inet_aton(PEER_IP4), socket.inet_aton(LOCAL_IP4))
    header += option_bytes
    checksum = checksum16(header)
    return Raw(header[:10] + struct.pack("!H", checksum) + header[12:] + body)


def checksum16(data):
    total = sum(struct.unpack("!%dH" % (len(data) // 2), data))
    while total > 0xFFFF:
        total = (total & 0xFFFF) + (total >> 16)
    return ~total & 0xFFFF


# ARP, plain, tagged and short
exc("arp_request_broadcast",
    Ether(dst="ff:ff:ff:ff:ff:ff", src=PEER_MAC) / ARP(op=1, hwsrc=PEER_MAC, psrc=PEER_IP4, pdst=LOCAL_IP4),
    ARP_R)
exc("arp_reply", eth() / ARP(op=2, hwsrc=PEER_MAC, psrc=PEER_IP4, pdst=LOCAL_IP4), ARP_R)
exc("arp_vlan", eth() / Dot1Q(vlan=5) / ARP(op=1, hwsrc=PEER_MAC, psrc=PEER_IP4, pdst=LOCAL_IP4), ARP_R)
drop("arp_short", bytes(eth() / ARP(op=1, hwsrc=PEER_MAC))[:14 + 20])
# ARP is taken before the destination MAC check
exc("arp_other_unicast_mac",
    eth(dst="02:00:00:00:cc:03") / ARP(op=1, hwsrc=PEER_MAC, psrc=PEER_IP4, pdst="10.0.0.9"), ARP_R)

# ICMP and ICMPv6, errors that quote an offloaded connection's tuple included
exc("icmp_echo", eth() / ip4() / ICMP(type=8) / Raw(b"ping" * 8), ICMP_R)
exc("icmp_frag_needed_quoting_tuple",
    eth() / IP(src="10.0.0.254", dst=LOCAL_IP4) / ICMP(type=3, code=4, nexthopmtu=1400) /
    IPerror(src=LOCAL_IP4, dst=PEER_IP4) / TCPerror(sport=80, dport=5000, seq=2000),
    ICMP_R)
exc("icmp_port_unreachable_quoting_tuple",
    eth() / ip4() / ICMP(type=3, code=3) /
    IPerror(src=LOCAL_IP4, dst=PEER_IP4) / TCPerror(sport=80, dport=5000),
    ICMP_R)
exc("icmpv6_echo", eth() / ip6() / ICMPv6EchoRequest(data=b"x" * 16), ICMP_R)
exc("icmpv6_neighbour_solicitation_unicast",
    eth() / ip6(hlim=255) / ICMPv6ND_NS(tgt=LOCAL_IP6), ICMP_R)
exc("icmpv6_neighbour_advertisement",
    eth() / ip6(hlim=255) / ICMPv6ND_NA(tgt=PEER_IP6, R=0, S=1, O=1), ICMP_R)
exc("icmpv6_packet_too_big_quoting_tuple",
    eth() / ip6() / ICMPv6PacketTooBig(mtu=1280) /
    IPerror6(src=LOCAL_IP6, dst=PEER_IP6) / TCPerror(sport=80, dport=5000),
    ICMP_R)
# A solicitation to the solicited-node group fails the MAC check before the protocol one
exc("icmpv6_neighbour_solicitation_multicast",
    Ether(dst="33:33:ff:00:00:01", src=PEER_MAC) /
    IPv6(src=PEER_IP6, dst="ff02::1:ff00:1", hlim=255) / ICMPv6ND_NS(tgt=LOCAL_IP6),
    NOT_LOCAL)

# Other protocols
exc("udp", eth() / ip4() / UDP(sport=53, dport=53) / Raw(b"q" * 20), NON_TCP)
exc("gre", eth() / ip4() / GRE() / Raw(b"g" * 20), NON_TCP)
exc("udp_ipv6", eth() / ip6() / UDP(sport=53, dport=53) / Raw(b"q" * 20), NON_TCP)

# Addresses not offloaded
exc("tcp_other_ip", eth() / IP(src=PEER_IP4, dst="10.0.0.9") / tcp(), NOT_LOCAL)
exc("tcp_other_ipv6", eth() / IPv6(src=PEER_IP6, dst="fd00::9") / tcp(), NOT_LOCAL)
exc("tcp_other_mac", eth(dst="02:00:00:00:cc:03") / ip4() / tcp(), NOT_LOCAL)
exc("tcp_broadcast_mac", eth(dst="ff:ff:ff:ff:ff:ff") / ip4() / tcp(), NOT_LOCAL)

# IPv4 fragments
exc("ipv4_more_fragments", eth() / ip4(flags="MF") / tcp() / Raw(b"f" * 40), FRAGMENT)
exc("ipv4_fragment_offset", eth() / ip4(frag=185) / Raw(b"f" * 40), FRAGMENT)
exc("ipv4_fragment_offset_8_bytes", eth() / ip4(frag=1) / Raw(b"f" * 8), FRAGMENT)

# IPv6 extension headers
exc("ipv6_hop_by_hop", eth() / ip6() / IPv6ExtHdrHopByHop() / tcp(), V6_EXT)
exc("ipv6_routing", eth() / ip6() / IPv6ExtHdrRouting() / tcp(), V6_EXT)
exc("ipv6_fragment", eth() / ip6() / IPv6ExtHdrFragment(m=1) / tcp(), V6_EXT)
exc("ipv6_destination_options", eth() / ip6() / IPv6ExtHdrDestOpt() / tcp(), V6_EXT)
exc("ipv6_esp", eth() / ip6(nh=50) / Raw(b"e" * 24), V6_EXT)
exc("ipv6_ah", eth() / ip6(nh=51) / Raw(b"a" * 24), V6_EXT)
exc("ipv6_mobility", eth() / ip6(nh=135) / Raw(b"m" * 24), V6_EXT)
exc("ipv6_hip", eth() / ip6(nh=139) / Raw(b"h" * 24), V6_EXT)
exc("ipv6_shim6", eth() / ip6(nh=140) / Raw(b"s" * 24), V6_EXT)
exc("ipv6_experimental_253", eth() / ip6(nh=253) / Raw(b"x" * 24), V6_EXT)
exc("ipv6_experimental_254", eth() / ip6(nh=254) / Raw(b"x" * 24), V6_EXT)
exc("ipv6_no_next_header", eth() / ip6(nh=59) / Raw(b"n" * 24), NON_TCP)

# Malformed Ethernet headers
exc("source_mac_multicast", eth(src="03:00:00:00:bb:02") / ip4() / tcp(), BAD_ETH)
exc("double_vlan_8100", eth() / Dot1Q(vlan=5) / Dot1Q(vlan=6) / ip4() / tcp(), BAD_ETH)
exc("double_vlan_88a8_inner", eth() / Dot1Q(vlan=5, type=0x88A8) / Raw(bytes(ip4() / tcp())),
    BAD_ETH)
# The source check comes first of all
exc("arp_source_mac_multicast",
    eth(src="01:00:5e:00:00:01") / ARP(op=2, hwsrc=PEER_MAC, psrc=PEER_IP4, pdst=LOCAL_IP4), BAD_ETH)

# Malformed IP headers
exc("ipv4_version_6", eth() / ip4(version=6) / tcp(), BAD_IP)
exc("ipv4_ihl_4", eth() / ip4(ihl=4) / tcp(), BAD_IP)
exc("ipv4_total_length_below_header", eth() / ip4(len=16) / tcp(), BAD_IP)
exc("ipv4_length_past_frame", eth() / ip4(len=200) / tcp(), BAD_IP)
exc("ipv6_version_4", eth() / IPv6(src=PEER_IP6, dst=LOCAL_IP6, version=4) / tcp(), BAD_IP)
exc("ipv6_length_past_frame", eth() / ip6(plen=400) / tcp(), BAD_IP)
# 14 + 60 + 60 bytes of headers run past the 128 captured
exc("headers_past_capture",
    Ether(dst=LOCAL_MAC, src=PEER_MAC, type=0x0800) / ip4_with_options(b"\x01" * 39 + b"\x00",
                             tcp_raw_options(b"\x01" * 36 + b"\x02\x04\x05\xb4")),
    BAD_IP)

# IPv4 header checksum, also before the address check
exc("ipv4_bad_header_checksum", eth() / ip4(chksum=0x1234) / tcp(), BAD_IP_CSUM)
exc("ipv4_bad_header_checksum_other_ip",
    eth() / IP(src=PEER_IP4, dst="10.0.0.9", chksum=0x1234) / tcp(), BAD_IP_CSUM)
exc("ipv4_bad_header_checksum_fragment", eth() / ip4(flags="MF", chksum=0x1234) / tcp(),
    BAD_IP_CSUM)
exc("ipv4_bad_header_checksum_udp", eth() / ip4(chksum=0x1234) / UDP() / Raw(b"u" * 8),
    BAD_IP_CSUM)

# Rules in order: the address before fragments and extension headers, fragments
# before the protocol
exc("ipv4_fragment_other_ip", eth() / IP(src=PEER_IP4, dst="10.0.0.9", flags="MF") / tcp(),
    NOT_LOCAL)
exc("ipv6_extension_other_ip",
    eth() / IPv6(src=PEER_IP6, dst="fd00::9") / IPv6ExtHdrHopByHop() / tcp(), NOT_LOCAL)
exc("icmp_fragment", eth() / ip4(flags="MF") / ICMP(type=8) / Raw(b"p" * 32), FRAGMENT)
exc("udp_fragment_offset", eth() / ip4(proto=17, frag=3) / Raw(b"u" * 24), FRAGMENT)

# Malformed TCP headers and options
exc("tcp_data_offset_4", eth() / ip4() / tcp(dataofs=4), BAD_TCP)
# The frame holds the 32-byte header that the IP length leaves no room for
exc("tcp_data_offset_past_ip_payload", eth() / ip4() / tcp(dataofs=8), BAD_TCP, size=80)
exc("tcp_option_kind_in_last_byte", eth() / ip4(proto=6) / tcp_raw_options(b"\x01\x01\x01\x02"),
    BAD_TCP)
exc("tcp_option_length_past_end", eth() / ip4(proto=6) / tcp_raw_options(b"\x01\x01\x08\x0a"),
    BAD_TCP)
exc("tcp_option_length_past_end_ipv6", eth() / ip6(nh=6) / tcp_raw_options(b"\x02\x08\x05\xb4", v6=True),
    BAD_TCP)
exc("tcp_unknown_kind_length_past_end", eth() / ip4(proto=6) / tcp_raw_options(b"\x01\x01\xfe\x08"),
    BAD_TCP)
exc("tcp_option_length_zero", eth() / ip4(proto=6) / tcp_raw_options(b"\x1e\x00\x01\x01"),
    BAD_TCP)
exc("tcp_option_length_one", eth() / ip4(proto=6) / tcp_raw_options(b"\x01\x1e\x01\x01"),
    BAD_TCP)
exc("tcp_syn_option_length_past_end",
    eth() / ip4(proto=6) / tcp_raw_options(b"\x02\x04\x05\xb4\x04\x02\x08\x0a\x00\x00\x00\x01",
                                          flags=0x02),
    BAD_TCP)
exc("tcp_data_offset_past_ip_payload_ipv6", eth() / ip6() / tcp(dataofs=8), BAD_TCP, size=86)

# Other ethertypes
exc("lldp_multicast", Ether(dst="01:80:c2:00:00:0e", src=PEER_MAC, type=0x88CC) /
    Raw(b"\x00" * 46), NOT_LOCAL)
exc("ethertype_lldp_unicast", Ether(dst=LOCAL_MAC, src=PEER_MAC, type=0x88CC) / Raw(b"\x00" * 46),
    OTHER_TYPE)
exc("ethertype_ipx", Ether(dst=LOCAL_MAC, src=PEER_MAC, type=0x8137) / Raw(b"\x00" * 46),
    OTHER_TYPE)

# Segments for the block, with option edges: (mss present, mss, ws present, ws, sack ok, ts)
seg("tcp_plain", eth() / ip4() / tcp())
seg("tcp_vlan", eth() / Dot1Q(vlan=7) / ip4() / tcp() / Raw(b"d" * 100))
seg("tcp_ipv6", eth() / ip6() / tcp() / Raw(b"d" * 100))
seg("tcp_syn_all_options",
    eth() / ip4() / tcp(flags="S", options=[("MSS", 1460), ("SAckOK", b""), ("Timestamp", (1, 0)),
                                            ("NOP", None), ("WScale", 7)]),
    (1, 1460, 1, 7, 1, 1))
seg("tcp_window_scale_15", eth() / ip4() / tcp(flags="S", options=[("WScale", 15)]),
    (0, 0, 1, 14, 0, 0))
seg("tcp_mss_wrong_length", eth() / ip4(proto=6) / tcp_raw_options(b"\x02\x03\x05\x01"),
    (0, 0, 0, 0, 0, 0))
seg("tcp_mss_twice", eth() / ip4(proto=6) / tcp_raw_options(b"\x02\x04\x05\xb4\x02\x04\x02\x18"),
    (1, 1460, 0, 0, 0, 0))
seg("tcp_options_fill_40",
    eth() / ip4(proto=6) / tcp_raw_options(b"\x01" * 21 + b"\x02\x04\x23\x28" + b"\x03\x03\x09" +
                                    b"\x04\x02" + b"\x08\x0a" + b"\x00\x00\x00\x05" +
                                    b"\x00\x00\x00\x06"),
    (1, 9000, 1, 9, 1, 1))
seg("tcp_eol_then_junk", eth() / ip4(proto=6) / tcp_raw_options(b"\x02\x04\x05\x78\x00\x03\x03\x09"),
    (1, 1400, 0, 0, 0, 0))
seg("tcp_ipv6_options", eth() / ip6() / tcp(options=[("MSS", 1440), ("NOP", None),
                                                     ("WScale", 0)]) / Raw(b"d" * 10),
    (1, 1440, 1, 0, 0, 0))
# Unknown kinds of any valid length are skipped, and the walk goes on past them
seg("tcp_unknown_kind_then_mss",
    eth() / ip4(proto=6) / tcp_raw_options(b"\x1e\x04\xaa\xbb\x02\x04\x05\x78"),
    (1, 1400, 0, 0, 0, 0))
seg("tcp_unknown_kinds_then_timestamps",
    eth() / ip4(proto=6) / tcp_raw_options(b"\xfe\x06\x00\x01\x02\x03\xfd\x02\x01\x01" +
                                          b"\x08\x0a\x00\x00\x00\x07\x00\x00\x00\x00"),
    (0, 0, 0, 0, 0, 1))
seg("tcp_unknown_kind_fills_options",
    eth() / ip4(proto=6) / tcp_raw_options(b"\x22\x28" + b"\x5a" * 38),
    (0, 0, 0, 0, 0, 0))
# A NOP is a whole option, so one in the last byte is well formed
seg("tcp_nop_in_last_byte", eth() / ip4(proto=6) / tcp_raw_options(b"\x03\x03\x07\x01"),
    (0, 0, 1, 7, 0, 0))
seg("tcp_nops_only", eth() / ip4(proto=6) / tcp_raw_options(b"\x01" * 12), (0, 0, 0, 0, 0, 0))
seg("tcp_window_scale_wrong_length",
    eth() / ip4(proto=6) / tcp_raw_options(b"\x03\x04\x07\x00\x03\x03\x05\x01"),
    (0, 0, 1, 5, 0, 0))
seg("tcp_sack_permitted_wrong_length",
    eth() / ip4(proto=6) / tcp_raw_options(b"\x04\x03\x00\x01"), (0, 0, 0, 0, 0, 0))
seg("tcp_timestamps_wrong_length",
    eth() / ip4(proto=6) / tcp_raw_options(b"\x08\x08\x00\x00\x00\x09\x00\x00\x01\x01\x01\x01"),
    (0, 0, 0, 0, 0, 0))
seg("tcp_syn_nop_padded",
    eth() / ip4(proto=6) / tcp_raw_options(b"\x01\x01\x02\x04\x05\xb4\x01\x03\x03\x02" +
                                          b"\x01\x01\x04\x02\x01\x01", flags=0x02),
    (1, 1460, 1, 2, 1, 0))
seg("tcp_syn_unknown_kind",
    eth() / ip4(proto=6) / tcp_raw_options(b"\x1e\x0c" + b"\x00" * 10 + b"\x02\x04\x05\x64",
                                          flags=0x02),
    (1, 1380, 0, 0, 0, 0))
seg("tcp_syn_ack_options",
    eth() / ip4() / tcp(flags="SA", options=[("MSS", 8960), ("NOP", None), ("WScale", 14),
                                             ("SAckOK", b""), ("NOP", None), ("NOP", None)]),
    (1, 8960, 1, 14, 1, 0))
seg("tcp_ipv6_syn_options",
    eth() / ip6() / tcp(flags="S", options=[("MSS", 1440), ("SAckOK", b""), ("Timestamp", (9, 0)),
                                            ("NOP", None), ("WScale", 9)]),
    (1, 1440, 1, 9, 1, 1))
# IPv4 options alone are not an exception
seg("tcp_ipv4_options", Ether(dst=LOCAL_MAC, src=PEER_MAC, type=0x0800) /
    ip4_with_options(b"\x01\x01\x01\x00", tcp_raw_options(b"\x02\x04\x05\xb4")),
    (1, 1460, 0, 0, 0, 0))
# The longest frame that passes the length check, with a VLAN tag
seg("tcp_vlan_1522", eth() / Dot1Q(vlan=9) / ip4() / tcp() / Raw(b"l" * 1464))
seg("tcp_bad_checksum", eth() / ip4() / tcp(chksum=0xBEEF) / Raw(b"c" * 30), outcome="segbad")

# Dropped before classification
drop("runt_13", bytes(eth())[:13])
drop("runt_vlan_17", bytes(eth() / Dot1Q(vlan=5) / ip4() / tcp())[:17])
drop("oversize_1523", bytes(eth() / ip4() / tcp() / Raw(b"o" * 1469)))
drop("ipv4_short_header", bytes(eth() / ip4())[:14 + 16])
drop("ipv6_short_header", bytes(eth() / ip6())[:14 + 36])
drop("tcp_short_header", bytes(eth() / ip4(len=30) / tcp())[:14 + 30])
# A 60-byte TCP header by its data offset in a 60-byte frame
drop("tcp_data_offset_past_frame", pad(eth() / ip4() / tcp(dataofs=15)))


def mac_hex(text):
    return text.replace(":", "")


print("// Generated by dv/cases/gen_exc_frames.py (scapy); do not edit by hand.")
print("// cfg: local MAC, IPv4 and IPv6 address")
print("// case: name outcome reason length mss_present mss ws_present ws sack_ok ts_present bytes")
print('localparam string EXC_CFG = "%s %s %s";' % (mac_hex(LOCAL_MAC), "0a000001",
                                                   "fd000000000000000000000000000001"))
print("localparam int EXC_CASES = %d;" % len(cases))
print("string exc_case_line[EXC_CASES] = '{")
lines = []
for name, outcome, reason, data, opts in cases:
    opts = opts or (0, 0, 0, 0, 0, 0)
    lines.append('    "%s %s %d %d %s %s"' % (name, outcome, reason, len(data),
                                               " ".join(str(v) for v in opts), data.hex()))
print(",\n".join(lines))
print("};")
