#!/usr/bin/env python3
"""Write the SRv6 stimulus of dv/cases with Scapy: a pcap of input frames and the commands that set up the engine."""
import argparse
import os
import random
import struct

from scapy.all import IP, UDP, Ether, IPv6, IPv6ExtHdrSegmentRouting, Raw, wrpcap

REDUCE_SID = 0xFC00000A00010017 << 64
LOCATOR_MISS = "fc00:a:1:55::1"
MAC_DST = "02:00:5e:00:10:01"
MAC_SRC = "02:00:5e:00:10:02"

OPS = ["SUM", "MIN", "MAX", "AND", "OR", "XOR"]
TYPES = ["S32", "U32", "S16", "U16"]


def addr(value):
    raw = value.to_bytes(16, "big")
    return ":".join("%x" % int.from_bytes(raw[i:i + 2], "big") for i in range(0, 16, 2))


def reduce_da(qid, pid, seq):
    return addr(REDUCE_SID | (qid << 56) | (pid << 50) | (seq << 34))


def ret_sid(qid, pid):
    return addr(((0xFC00000B00000000 | (qid << 16) | pid) << 64))


def lane_width(typ):
    return 16 if typ.startswith(("S16", "U16")) else 32


def random_lanes(rng, typ, count):
    width = lane_width(typ)
    signed = typ.startswith("S")
    low = -(1 << (width - 1)) if signed else 0
    high = (1 << (width - 1)) - 1 if signed else (1 << width) - 1
    picks = [0, 1, -1 if signed else high, high, low, high - 1, low + 1]
    return [rng.choice(picks) if rng.random() < 0.5 else rng.randint(low, high) for _ in range(count)]


def pack_lanes(typ, values):
    width = lane_width(typ)
    mask = (1 << width) - 1
    return b"".join((v & mask).to_bytes(width // 8, "big") for v in values)


def contribution(qid, pid, seq, payload, tag, da=None, next_sid=None):
    seg1 = reduce_da(qid, pid, seq)
    srh = IPv6ExtHdrSegmentRouting(addresses=[next_sid or "fc00:c:0:%x::" % qid, seg1], segleft=1, lastentry=1,
                                   tag=tag, nh=59)
    return (Ether(dst=MAC_DST, src=MAC_SRC) / IPv6(src="2001:db8:0:40:0:%x:0:%x" % (qid, pid), dst=da or seg1, hlim=64,
                                                   fl=pid) / srh / Raw(payload))


def queue_cmds(qid, fanin, slots, nbytes, op, typ, epoch, ret_base):
    children = " ".join("child=" + ret_sid(qid, p) for p in range(fanin))
    return ["group_set gid=255 base=%d %s" % (ret_base, children),
            "queue_open qid=%d fanin=%d slots=%d bytes=%d op=%s type=%s epoch=%d credit_batch=1 ret_base=%d" %
            (qid, fanin, slots, nbytes, op, typ, epoch, ret_base)]


def interleave(rng, per_producer):
    """Random order across producers, each producer's own order kept."""
    queues = [list(frames) for frames in per_producer if frames]
    out = []
    while queues:
        q = rng.choice(queues)
        out.append(q.pop(0))
        if not q:
            queues.remove(q)
    return out


def reduce_mix(rng):
    """One signed saturating queue among pass-through frames and dropped frames."""
    qid, fanin, slots, nbytes, epoch = 7, 2, 4, 128, 1
    cmds = queue_cmds(qid, fanin, slots, nbytes, "SUM", "S32_SAT", epoch, 0)
    frames = [Ether(dst=MAC_DST, src=MAC_SRC) / IP(dst="10.0.0.1") / UDP(sport=1000, dport=2000) /
              Raw(bytes(rng.randrange(256) for _ in range(100)))]
    transit = IPv6ExtHdrSegmentRouting(addresses=["2001:db8:ff::1", "2001:db8:77::5"], segleft=1, lastentry=1, nh=59)
    frames.append(Ether(dst=MAC_DST, src=MAC_SRC) / IPv6(src="2001:db8::9", dst="2001:db8:77::5") / transit /
                  Raw(b"\x11" * 200))
    for seq in range(slots):
        for pid in range(fanin):
            frames.append(contribution(qid, pid, seq, pack_lanes("S32", random_lanes(rng, "S32", nbytes // 4)), epoch))
        if seq == 1:
            # DA differs from Segment List[SL]: malformed
            frames.append(contribution(qid, 0, 2, bytes(nbytes), epoch, da=reduce_da(qid, 0, 3)))
            # stale epoch
            frames.append(contribution(qid, 1, 2, bytes(nbytes), epoch + 1))
            # LOCATOR without a function: unmatched
            miss = IPv6ExtHdrSegmentRouting(addresses=[LOCATOR_MISS], segleft=0, lastentry=0, nh=59)
            frames.append(Ether(dst=MAC_DST, src=MAC_SRC) / IPv6(src="2001:db8::9", dst=LOCATOR_MISS) / miss /
                          Raw(b"\x22" * 40))
            # 64 bytes: too short to be looked up, passes through untouched
            frames.append(Ether(dst=MAC_DST, src=MAC_SRC) / IPv6(src="2001:db8::9", dst=addr(REDUCE_SID), nh=43,
                                                                 plen=10) / Raw(bytes(10)))
    return frames, cmds


def ops_mix(rng):
    """Every op and lane type, two slots each, producers randomly interleaved."""
    cmds = []
    per_producer = []
    qid = 0
    ret_base = 0
    for op in OPS:
        for typ in TYPES:
            for sat in ([False, True] if op == "SUM" else [False]):
                fanin = rng.randint(2, 4)
                full_type = typ + ("_SAT" if sat else "")
                cmds += queue_cmds(qid, fanin, 2, 64, op, full_type, qid + 1, ret_base)
                for pid in range(fanin):
                    per_producer.append([contribution(qid, pid, seq, pack_lanes(typ, random_lanes(
                        rng, typ, 64 * 8 // lane_width(typ))), qid + 1) for seq in range(2)])
                qid += 1
                ret_base += fanin
    return interleave(rng, per_producer), cmds


CASES = {"reduce_mix": reduce_mix, "ops_mix": ops_mix}


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", default=os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "cases"))
    parser.add_argument("--seed", type=int, default=7)
    args = parser.parse_args()
    for name, make in CASES.items():
        frames, cmds = make(random.Random(args.seed))
        wrpcap(os.path.join(args.out, name + ".pcap"), frames)
        with open(os.path.join(args.out, name + ".cmds"), "w") as out:
            out.write("\n".join(cmds) + "\n")
        print("wrote %s.pcap (%d frames) and %s.cmds" % (name, len(frames), name))


if __name__ == "__main__":
    main()
