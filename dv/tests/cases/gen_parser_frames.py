#!/usr/bin/env python3
"""Parser test frames."""

import random
import struct
import sys
from pathlib import Path

from scapy.all import (ARP, GRE, ICMP, IP, SCTP, TCP, UDP, VXLAN, Dot1AD, Dot1Q, Ether,
                       IPOption_NOP, IPOption_RR, Raw)
from scapy.contrib.geneve import GENEVE
from scapy.layers.inet6 import (ICMPv6DestUnreach, ICMPv6EchoRequest, IPv6, IPv6ExtHdrDestOpt,
                                IPv6ExtHdrFragment, IPv6ExtHdrHopByHop, IPv6ExtHdrRouting, PadN)

OUTPUT = Path(__file__).resolve().parent / "parser_frames.pcap"
SEED = 20261220
WINDOW = 128
ETHERNET_LINK = 1

# Tunnel ports of the second run, where the registers are moved off the defaults
ALT_VXLAN, ALT_GENEVE, ALT_GTPU = 4790, 6082, 2153

rng = random.Random(SEED)


def mac():
    return ":".join(f"{rng.randrange(256):02x}" for _ in range(6))


def ipv4():
    return ".".join(str(rng.randrange(1, 255)) for _ in range(4))


def ipv6():
    return ":".join(f"{rng.randrange(65536):x}" for _ in range(8))


def high_port():
    return rng.randrange(20000, 65000)


def l2(tags):
    """Ethernet with VLAN tags given as TPIDs, outermost first."""
    if not tags:
        return Ether(dst=mac(), src=mac())
    frame = Ether(dst=mac(), src=mac(), type=tags[0])
    for index, _ in enumerate(tags):
        following = tags[index + 1] if index + 1 < len(tags) else None
        tag = Dot1Q(prio=rng.randrange(8), id=rng.randrange(2), vlan=rng.randrange(4096))
        if following:
            tag.type = following
        frame = frame / tag
    return frame


def l4(kind, v6=False):
    if kind == "tcp":
        return TCP(sport=rng.randrange(1, 65536), dport=rng.randrange(1, 65536),
                   flags=rng.randrange(1, 256))
    if kind == "udp":
        return UDP(sport=high_port(), dport=rng.choice([53, 123, 443, 8080, 10000]))
    if kind == "sctp":
        return SCTP(sport=rng.randrange(1, 65536), dport=rng.randrange(1, 65536))
    if kind == "icmp":
        if v6:
            return rng.choice([ICMPv6EchoRequest(), ICMPv6DestUnreach(code=rng.randrange(5))])
        return ICMP(type=rng.choice([0, 3, 8, 11]), code=rng.randrange(4))
    return Raw(bytes(rng.randrange(256) for _ in range(16)))


def l3v4(kind, options=False, frag=None):
    proto = {"tcp": 6, "udp": 17, "sctp": 132, "icmp": 1}.get(kind, 50)
    header = IP(src=ipv4(), dst=ipv4(), tos=rng.randrange(256), ttl=rng.randrange(1, 256),
                proto=proto)
    if options:
        header.options = rng.choice([[IPOption_RR()], [IPOption_NOP()] * 4,
                                     [IPOption_RR(length=15)]])
    if frag == "first":
        header.flags = "MF"
    elif frag == "later":
        header.frag = rng.randrange(1, 400)
        header.flags = rng.choice([0, 1])
    return header


def ext_header(kind, size=8):
    if kind == "hop":
        return IPv6ExtHdrHopByHop(options=[PadN(optdata=b"\0" * (size - 4))])
    if kind == "dest":
        return IPv6ExtHdrDestOpt(options=[PadN(optdata=b"\0" * (size - 4))])
    if kind == "route":
        return IPv6ExtHdrRouting(addresses=[ipv6() for _ in range((size - 8) // 16)])
    if kind == "frag_first":
        return IPv6ExtHdrFragment(offset=0, m=1, id=rng.randrange(1 << 32))
    return IPv6ExtHdrFragment(offset=rng.randrange(1, 400), m=rng.randrange(2),
                              id=rng.randrange(1 << 32))


def l3v6(exts=(), sizes=None):
    header = IPv6(src=ipv6(), dst=ipv6(), tc=rng.randrange(256), fl=rng.randrange(1 << 20),
                  hlim=rng.randrange(1, 256))
    for index, kind in enumerate(exts):
        size = sizes[index] if sizes else 8
        header = header / ext_header(kind, size)
    return header


def inner_ip(kind, l4_kind, exts=()):
    if kind == "v4":
        return l3v4(l4_kind) / l4(l4_kind)
    return l3v6(exts) / l4(l4_kind, v6=True)


def gtpu_header(teid, inner, optional=False, extensions=0):
    """GTP-U G-PDU, built byte by byte so the option and extension layout is exact."""
    flags = 0x30
    tail = b""
    if extensions:
        flags |= 0x04
    if optional and not extensions:
        flags |= rng.choice([0x02, 0x01])
    if flags & 0x07:
        next_type = 0x85 if extensions else 0
        tail = struct.pack("!HBB", rng.randrange(65536), 0, next_type)
        if extensions >= 1:
            tail += bytes([1, 0x00, rng.randrange(64), 0x40 if extensions >= 2 else 0])
        if extensions >= 2:
            second_next = 0xC0 if extensions == 3 else 0
            tail += bytes([1]) + struct.pack("!H", high_port()) + bytes([second_next])
        if extensions == 3:
            tail += bytes([1]) + struct.pack("!H", rng.randrange(65536)) + bytes([0])
    body = tail + inner
    return struct.pack("!BBHI", flags, 0xFF, len(body), teid) + body


def gtpu_extended(teid, lengths, inner):
    """G-PDU whose extension headers have the given lengths in 4-byte units."""
    tail = struct.pack("!HBB", rng.randrange(65536), 0, 0x85)
    for index, length in enumerate(lengths):
        next_type = 0x85 if index + 1 < len(lengths) else 0
        content = bytes(rng.randrange(256) for _ in range(max(4 * length - 2, 0)))
        tail += bytes([length]) + content + bytes([next_type])
    body = tail + inner
    return struct.pack("!BBHI", 0x34, 0xFF, len(body), teid) + body


def pad(frame, length):
    data = bytes(frame)
    if len(data) < length:
        data += bytes(rng.randrange(256) for _ in range(length - len(data)))
    return data


def main():
    frames = []

    def add(name, frame, length=None):
        data = bytes(frame) if length is None else pad(frame, length)
        frames.append((name, data))

    tag_sets = [[], [0x8100], [0x88A8], [0x8100, 0x88A8], [0x88A8, 0x8100], [0x8100, 0x8100]]

    # Outer L2, IPv4 and IPv6 over every tag set
    for tags in tag_sets:
        tag_name = "-".join(f"{t:04x}" for t in tags) or "untagged"
        for kind in ("tcp", "udp", "sctp", "icmp", "other"):
            add(f"v4-{kind}-{tag_name}", l2(tags) / l3v4(kind) / l4(kind))
            add(f"v4opt-{kind}-{tag_name}", l2(tags) / l3v4(kind, options=True) / l4(kind))
            add(f"v6-{kind}-{tag_name}", l2(tags) / l3v6() / l4(kind, v6=True))
        add(f"arp-{tag_name}", l2(tags) / ARP(psrc=ipv4(), pdst=ipv4()))
    add("three-tags", l2([0x8100, 0x8100, 0x8100]) / l3v4("tcp") / l4("tcp"))

    # IPv4 fragments
    for kind in ("tcp", "udp", "icmp"):
        add(f"v4-first-frag-{kind}", l2([]) / l3v4(kind, frag="first") / l4(kind))
        add(f"v4-later-frag-{kind}", l2([]) / l3v4(kind, frag="later") / l4("other"))

    # IPv6 extension headers, zero to three
    ext_sets = [("hop",), ("route",), ("dest",), ("frag_first",), ("frag_later",),
                ("hop", "dest"), ("hop", "frag_first"), ("route", "frag_later"),
                ("dest", "route"), ("hop", "dest", "route"), ("hop", "route", "frag_first"),
                ("dest", "frag_first", "hop")]
    for exts in ext_sets:
        for kind in ("tcp", "udp", "sctp", "icmp"):
            add(f"v6-{'-'.join(exts)}-{kind}", l2(rng.choice(tag_sets)) / l3v6(exts) /
                l4(kind, v6=True))

    # Extension headers that push L4 past the window
    for sizes, kind in (((48, 16), "tcp"), ((40, 32), "udp"), ((72,), "tcp"), ((56, 16), "icmp"),
                        ((64, 8), "sctp"), ((24, 40), "tcp"), ((48, 40), "udp")):
        exts = ("hop", "dest")[:len(sizes)]
        frame = l2([]) / l3v6(exts, sizes) / l4(kind, v6=True)
        name = f"v6-long-ext-{kind}-{'-'.join(map(str, sizes))}"
        add(name, frame, length=len(bytes(frame)) + 200)

    # Malformed IPv4 and wrong IP versions
    for ihl in (0, 3, 4):
        add(f"v4-ihl{ihl}", l2([]) / IP(ihl=ihl, src=ipv4(), dst=ipv4()) / l4("tcp"))
    add("v4-type-v6-header", Ether(dst=mac(), src=mac(), type=0x0800) / IPv6() / l4("udp"))
    add("v6-type-v4-header", Ether(dst=mac(), src=mac(), type=0x86DD) / IP() / l4("tcp"))
    add("v4-version5", Ether(dst=mac(), src=mac()) / IP(version=5) / l4("tcp"))

    # VXLAN with every inner combination
    for outer in ("v4", "v6"):
        for inner_tags in ([], [0x8100], [0x88A8, 0x8100]):
            for inner_kind in ("v4", "v6"):
                for kind in ("tcp", "udp", "icmp", "sctp"):
                    under = IP(src=ipv4(), dst=ipv4()) if outer == "v4" else IPv6(src=ipv6(),
                                                                                  dst=ipv6())
                    add(f"vxlan-{outer}-tags{len(inner_tags)}-{inner_kind}-{kind}",
                        l2(rng.choice(tag_sets[:3])) / under /
                        UDP(sport=high_port(), dport=4789) / VXLAN(vni=rng.randrange(1 << 24)) /
                        l2(inner_tags) / inner_ip(inner_kind, kind))

    # GENEVE with options and the three protocol types
    for option_words in (0, 1, 2, 5):
        for proto in (0x6558, 0x0800, 0x86DD, 0x88CC):
            kind = rng.choice(["tcp", "udp", "icmp"])
            if proto == 0x6558:
                payload = l2(rng.choice(tag_sets[:3])) / inner_ip(rng.choice(["v4", "v6"]), kind)
            elif proto == 0x0800:
                payload = inner_ip("v4", kind)
            elif proto == 0x86DD:
                payload = inner_ip("v6", kind)
            else:
                payload = Raw(bytes(20))
            options = bytes(4 * option_words)
            outer = rng.choice([IP(src=ipv4(), dst=ipv4()), IPv6(src=ipv6(), dst=ipv6())])
            add(f"geneve-opt{option_words}-{proto:04x}", l2([]) / outer /
                UDP(sport=high_port(), dport=6081) /
                GENEVE(vni=rng.randrange(1 << 24), proto=proto, optionlen=option_words) /
                Raw(options) / payload)

    # GRE, keyed and not, with and without checksum
    for key in (True, False):
        for checksum in (True, False):
            for proto in (0x6558, 0x0800, 0x86DD):
                kind = rng.choice(["tcp", "udp", "sctp", "icmp"])
                if proto == 0x6558:
                    payload = l2(rng.choice(tag_sets)) / inner_ip(rng.choice(["v4", "v6"]), kind)
                else:
                    payload = inner_ip("v4" if proto == 0x0800 else "v6", kind)
                header = GRE(proto=proto, chksum_present=int(checksum), key_present=int(key))
                if key:
                    header.key = rng.randrange(1 << 32)
                outer = rng.choice([IP(src=ipv4(), dst=ipv4(), proto=47),
                                    IPv6(src=ipv6(), dst=ipv6(), nh=47)])
                add(f"gre-k{int(key)}-c{int(checksum)}-{proto:04x}",
                    l2(rng.choice(tag_sets[:3])) / outer / header / payload)

    # GTP-U with optional fields and extension headers
    for optional, extensions in ((False, 0), (True, 0), (True, 1), (True, 2)):
        for inner_kind in ("v4", "v6"):
            for kind in ("tcp", "udp", "icmp"):
                inner = bytes(inner_ip(inner_kind, kind))
                outer = rng.choice([IP(src=ipv4(), dst=ipv4()), IPv6(src=ipv6(), dst=ipv6())])
                add(f"gtpu-opt{int(optional)}-ext{extensions}-{inner_kind}-{kind}",
                    l2([]) / outer / UDP(sport=high_port(), dport=2152) /
                    Raw(gtpu_header(rng.randrange(1 << 32), inner, optional, extensions)))
    bad = bytes([0x50]) + bytes(19)
    add("gtpu-inner-version5", l2([]) / IP() / UDP(sport=high_port(), dport=2152) /
        Raw(gtpu_header(rng.randrange(1 << 32), bad)))

    # Tunnel ports of the second run, and a tunnel port used as a source port only
    add("alt-vxlan", l2([]) / IP() / UDP(sport=high_port(), dport=ALT_VXLAN) /
        VXLAN(vni=rng.randrange(1 << 24)) / l2([]) / inner_ip("v4", "tcp"))
    add("alt-geneve", l2([]) / IP() / UDP(sport=high_port(), dport=ALT_GENEVE) /
        GENEVE(vni=rng.randrange(1 << 24), proto=0x0800) / inner_ip("v4", "udp"))
    add("alt-gtpu", l2([]) / IP() / UDP(sport=high_port(), dport=ALT_GTPU) /
        Raw(gtpu_header(rng.randrange(1 << 32), bytes(inner_ip("v6", "tcp")))))
    add("vxlan-port-as-source", l2([]) / IP() / UDP(sport=4789, dport=high_port()) /
        Raw(bytes(30)))

    # Inner headers that end past the window
    add("vxlan-inner-l4-past-window", l2([0x8100, 0x88A8]) / IPv6() / UDP(sport=high_port(),
        dport=4789) / VXLAN(vni=77) / l2([0x8100, 0x8100]) / l3v4("tcp") / l4("tcp"),
        length=240)
    add("geneve-options-past-window", l2([]) / IPv6() / UDP(sport=high_port(), dport=6081) /
        GENEVE(vni=5, proto=0x0800, optionlen=20) / Raw(bytes(80)) / inner_ip("v4", "tcp"))

    # Frames longer than the window, for the length rule
    for length in (129, 200, 600, 1514, 9000):
        add(f"long-v4-{length}", l2(rng.choice(tag_sets)) / l3v4("udp") / l4("udp") /
            Raw(bytes(length - 60)))
        add(f"long-v6-{length}", l2(rng.choice(tag_sets)) / l3v6(("hop",)) /
            l4("tcp", v6=True) / Raw(bytes(length - 80)))
        add(f"long-arp-{length}", l2([]) / ARP(), length=length)
    add("long-vxlan", l2([]) / IP() / UDP(sport=high_port(), dport=4789) / VXLAN(vni=9) /
        l2([]) / inner_ip("v4", "tcp") / Raw(bytes(300)))

    # Frames cut short inside every kind of header
    complete = [f for f in frames if len(f[1]) <= WINDOW]
    for name, data in rng.sample(complete, 60):
        cut = rng.randrange(1, len(data))
        frames.append((f"cut{cut}-{name}", data[:cut]))
    for cut in (0, 6, 13, 14, 16, 17, 18):
        frames.append((f"cut{cut}-vlan", bytes(l2([0x8100, 0x88A8]) / l3v4("tcp") /
                                               l4("tcp"))[:cut] or b"\0"))

    # Tunnel headers that start inside the window and end past it
    under = l2([]) / l3v6(("hop", "dest"), (48, 16))
    add("gtpu-echo-past-window", under / UDP(sport=high_port(), dport=2152) /
        Raw(struct.pack("!BBHI", 0x32, 0x01, 4, 0) + bytes(4)), length=200)
    add("gtpu-gpdu-past-window", under / UDP(sport=high_port(), dport=2152) /
        Raw(gtpu_header(rng.randrange(1 << 32), bytes(inner_ip("v4", "udp")))), length=200)
    add("vxlan-past-window", under / UDP(sport=high_port(), dport=4789) / VXLAN(vni=3) /
        l2([]) / inner_ip("v4", "tcp"), length=200)

    # GTP-U whose second extension header names a third
    for inner_kind in ("v4", "v6"):
        inner = bytes(inner_ip(inner_kind, "udp"))
        add(f"gtpu-opt1-ext3-{inner_kind}-udp", l2([]) / IP(src=ipv4(), dst=ipv4()) /
            UDP(sport=high_port(), dport=2152) /
            Raw(gtpu_header(rng.randrange(1 << 32), inner, True, 3)))

    # IPv6 extension headers cut by the frame end, the first one and the second one
    ext_sizes = {"hop": 8, "dest": 16, "route": 24, "frag_first": 8}
    ext_pairs = (("hop", "dest"), ("dest", "route"), ("hop", "frag_first"),
                 ("route", "frag_first"), ("frag_first", "dest"))

    def v6_tail(exts, sizes=None):
        sizes = sizes or [ext_sizes[kind] for kind in exts]
        return l3v6(exts, sizes) / l4("tcp", v6=True), sizes

    def add_cuts(prefix, frame, tail, sizes, cuts):
        data = bytes(frame)
        start = len(data) - len(bytes(tail)) + 40 + sum(sizes[:-1])
        for cut in cuts:
            frames.append((f"{prefix}-cut{cut}", data[:start + cut]))

    for kind, size in ext_sizes.items():
        tail, sizes = v6_tail((kind,))
        add_cuts(f"v6-ext1-{kind}", l2(rng.choice(tag_sets)) / tail, tail, sizes,
                 (0, 1, 2, 5, size - 1))
    for exts in ext_pairs:
        tail, sizes = v6_tail(exts)
        add_cuts(f"v6-ext2-{'-'.join(exts)}", l2(rng.choice(tag_sets)) / tail, tail, sizes,
                 (0, 1, 2, sizes[1] - 1))

    # The same in an inner IPv6 header under each tunnel
    def tunnelled(tunnel, inner):
        if tunnel == "gre":
            return l2([]) / IP(src=ipv4(), dst=ipv4(), proto=47) / GRE(proto=0x86DD) / inner
        if tunnel == "gre-eth":
            return (l2([]) / IPv6(src=ipv6(), dst=ipv6(), nh=47) /
                    GRE(proto=0x6558, key_present=1, key=rng.randrange(1 << 32)) /
                    l2([0x8100]) / inner)
        if tunnel == "vxlan":
            return (l2([]) / IP(src=ipv4(), dst=ipv4()) / UDP(sport=high_port(), dport=4789) /
                    VXLAN(vni=rng.randrange(1 << 24)) / l2([]) / inner)
        if tunnel == "geneve":
            return (l2([]) / IP(src=ipv4(), dst=ipv4()) / UDP(sport=high_port(), dport=6081) /
                    GENEVE(vni=rng.randrange(1 << 24), proto=0x86DD) / inner)
        return (l2([]) / IP(src=ipv4(), dst=ipv4()) / UDP(sport=high_port(), dport=2152) /
                Raw(gtpu_header(rng.randrange(1 << 32), bytes(inner))))

    for tunnel in ("gre", "vxlan"):
        for kind, size in ext_sizes.items():
            tail, sizes = v6_tail((kind,))
            add_cuts(f"{tunnel}-inner-ext1-{kind}", tunnelled(tunnel, tail), tail, sizes,
                     (0, 1, size - 1))
        for exts in ext_pairs[:3]:
            tail, sizes = v6_tail(exts)
            add_cuts(f"{tunnel}-inner-ext2-{'-'.join(exts)}", tunnelled(tunnel, tail), tail,
                     sizes, (0, 2))
    for tunnel in ("gre-eth", "geneve", "gtpu"):
        tail, sizes = v6_tail(("dest",))
        add_cuts(f"{tunnel}-inner-ext1-dest", tunnelled(tunnel, tail), tail, sizes, (1,))
        tail, sizes = v6_tail(("hop", "dest"))
        add_cuts(f"{tunnel}-inner-ext2-hop-dest", tunnelled(tunnel, tail), tail, sizes, (3,))

    # IPv6 extension headers that end past the window
    for tags, exts, sizes in (([], ("hop",), [80]), ([0x8100, 0x88A8], ("route",), [88]),
                              ([0x8100], ("hop", "frag_first"), [64, 8]),
                              ([], ("hop", "dest"), [72, 16]), ([], ("dest", "route"), [64, 24])):
        tail, sizes = v6_tail(exts, sizes)
        add(f"v6-ext{len(exts)}-{'-'.join(exts)}-past-window", l2(tags) / tail)
    for tunnel, exts, sizes in (("vxlan", ("dest",), [32]), ("vxlan", ("hop", "dest"), [16, 16]),
                                ("gre", ("hop",), [56]), ("gre", ("hop", "frag_first"), [48, 8])):
        tail, sizes = v6_tail(exts, sizes)
        add(f"{tunnel}-inner-ext{len(exts)}-{'-'.join(exts)}-past-window",
            tunnelled(tunnel, tail))

    # GTP-U extension headers cut by the frame end, empty, or ending past the window
    def gtpu_frame(lengths, inner_kind, outer_kind, under=None):
        inner = bytes(inner_ip(inner_kind, "udp"))
        if under is None:
            under = l2([]) / (IP(src=ipv4(), dst=ipv4()) if outer_kind == "v4" else
                              IPv6(src=ipv6(), dst=ipv6()))
        return (under / UDP(sport=high_port(), dport=2152) /
                Raw(gtpu_extended(rng.randrange(1 << 32), lengths, inner)))

    cases = (((1,), 1, 0), ((1,), 1, 1), ((1,), 1, 2), ((1,), 1, 3), ((2,), 1, 5),
             ((3, 1), 1, 11), ((1, 1), 2, 0), ((1, 1), 2, 1), ((1, 1), 2, 2), ((1, 1), 2, 3),
             ((1, 2), 2, 6), ((2, 3), 2, 10))
    for index, (lengths, which, cut) in enumerate(cases):
        outer_kind = ("v4", "v6")[index % 2]
        inner_kind = ("v4", "v6")[index // 2 % 2]
        data = bytes(gtpu_frame(lengths, inner_kind, outer_kind))
        start = 14 + (20 if outer_kind == "v4" else 40) + 8 + 12 + 4 * sum(lengths[:which - 1])
        frames.append((f"gtpu-ext-{'-'.join(map(str, lengths))}-{outer_kind}-cut{which}.{cut}",
                       data[:start + cut]))
    for lengths in ((0,), (1, 0), (2, 0)):
        for inner_kind in ("v4", "v6"):
            add(f"gtpu-ext-{'-'.join(map(str, lengths))}-{inner_kind}",
                gtpu_frame(lengths, inner_kind, rng.choice(["v4", "v6"])))
    for lengths in ((2,), (1, 1), (1, 2)):
        under = l2([]) / l3v6(("hop",), (48,))
        add(f"gtpu-ext-{'-'.join(map(str, lengths))}-past-window",
            gtpu_frame(lengths, "v4", "v6", under))

    # GRE with a sequence number, whole and cut inside the sequence number
    for key, checksum, proto in ((True, False, 0x0800), (False, True, 0x86DD),
                                 (True, True, 0x0800)):
        header = GRE(proto=proto, chksum_present=int(checksum), key_present=int(key),
                     seqnum_present=1, sequence_number=rng.randrange(1 << 32))
        if key:
            header.key = rng.randrange(1 << 32)
        payload = inner_ip("v4" if proto == 0x0800 else "v6", "tcp")
        add(f"gre-seq-k{int(key)}-c{int(checksum)}-{proto:04x}",
            l2([]) / IP(src=ipv4(), dst=ipv4(), proto=47) / header / payload)
    data = bytes(l2([]) / IP(src=ipv4(), dst=ipv4(), proto=47) /
                 GRE(proto=0x0800, key_present=1, key=rng.randrange(1 << 32), seqnum_present=1) /
                 inner_ip("v4", "udp"))
    frames.append(("gre-seq-k1-c0-cut2", data[:14 + 20 + 8 + 2]))

    # Inner IP headers cut under tunnels that carry IP directly
    inner = bytes(inner_ip("v4", "udp"))
    data = bytes(l2([]) / IP(src=ipv4(), dst=ipv4()) / UDP(sport=high_port(), dport=6081) /
                 GENEVE(vni=rng.randrange(1 << 24), proto=0x0800) / inner)
    frames.append(("geneve-0800-inner-cut10", data[:14 + 20 + 8 + 8 + 10]))
    data = bytes(l2([]) / IP(src=ipv4(), dst=ipv4(), proto=47) / GRE(proto=0x86DD) /
                 inner_ip("v6", "tcp"))
    frames.append(("gre-86dd-inner-cut20", data[:14 + 20 + 4 + 20]))
    data = bytes(l2([]) / IP(src=ipv4(), dst=ipv4()) / UDP(sport=high_port(), dport=2152) /
                 Raw(gtpu_header(rng.randrange(1 << 32), inner)))
    frames.append(("gtpu-v4-inner-cut10", data[:14 + 20 + 8 + 8 + 10]))

    # Extension headers behind a non-first IPv6 fragment, whole and cut
    tail = l3v6(("frag_later", "dest"), [8, 16]) / l4("tcp", v6=True)
    data = bytes(l2([]) / tail)
    frames.append(("v6-frag_later-dest-tcp", data))
    frames.append(("v6-frag_later-dest-cut5", data[:14 + 40 + 8 + 5]))

    # Write the capture and the frame names
    with open(OUTPUT, "wb") as capture:
        capture.write(struct.pack("<IHHiIII", 0xA1B2C3D4, 2, 4, 0, 0, 65535, ETHERNET_LINK))
        for index, (_, data) in enumerate(frames):
            capture.write(struct.pack("<IIII", index, 0, len(data), len(data)) + data)
    names = OUTPUT.with_suffix(".names")
    names.write_text("".join(f"{name}\n" for name, _ in frames))
    print(f"gen_parser_frames: wrote {len(frames)} frames to {OUTPUT.name} and {names.name}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
