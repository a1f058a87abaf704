#!/usr/bin/env python3
"""Check an output pcap of the top-level testbench against the Scapy stimulus, and decode it with tshark."""
import argparse
import shutil
import struct
import subprocess
import sys

from scapy.all import IPv6, IPv6ExtHdrSegmentRouting, rdpcap

ENGINE_SRC = "fc00:a:1::1"
ETH_DST = bytes.fromhex("02005e0000aa")
ETH_SRC = bytes.fromhex("02005e0000bb")
HOP_LIMIT = 64
LOCAL_PREFIX = "fc00:a:1:"
REDUCE_PREFIX = "fc00:a:1:17:"


def norm(address):
    return IPv6(dst=address).dst


def read_queues(path):
    """Queue configurations and return SIDs from the command file, in the requirement's text form."""
    queues = {}
    children = {}
    for line in open(path):
        words = line.split()
        if not words:
            continue
        fields = dict(w.split("=", 1) for w in words[1:] if "=" in w)
        if words[0] == "group_set":
            sids = [w.split("=", 1)[1] for w in words[1:] if w.startswith("child=")]
            for i, sid in enumerate(sids):
                children[int(fields["base"]) + i] = norm(sid)
        elif words[0] == "queue_open":
            typ = fields["type"]
            q = {"fanin": int(fields["fanin"]), "slots": int(fields["slots"]), "bytes": int(fields["bytes"]),
                 "op": fields["op"], "type": typ.replace("_SAT", ""), "sat": typ.endswith("_SAT"),
                 "epoch": int(fields["epoch"]), "batch": int(fields.get("credit_batch", 1)),
                 "ret_base": int(fields["ret_base"])}
            queues[int(fields["qid"])] = q
    for qid, q in queues.items():
        q["ret"] = [children[q["ret_base"] + p] for p in range(q["fanin"])]
    return queues


def lanes(typ, payload):
    width = 16 if typ in ("S16", "U16") else 32
    fmt = {"S32": ">i", "U32": ">I", "S16": ">h", "U16": ">H"}[typ]
    return [struct.unpack(fmt, payload[i:i + width // 8])[0] for i in range(0, len(payload), width // 8)], width


def combine(q, contributions):
    width = 16 if q["type"] in ("S16", "U16") else 32
    signed = q["type"].startswith("S")
    low = -(1 << (width - 1)) if signed else 0
    high = (1 << (width - 1)) - 1 if signed else (1 << width) - 1
    out = []
    for column in zip(*contributions):
        if q["op"] == "SUM":
            value = sum(column)
            if q["sat"]:
                value = max(low, min(high, value))
        elif q["op"] == "MIN":
            value = min(column)
        elif q["op"] == "MAX":
            value = max(column)
        else:
            value = column[0] & ((1 << width) - 1)
            for v in column[1:]:
                v &= (1 << width) - 1
                value = value & v if q["op"] == "AND" else value | v if q["op"] == "OR" else value ^ v
        out.append((value & ((1 << width) - 1)).to_bytes(width // 8, "big"))
    return b"".join(out)


def expected(frames, queues):
    """Pass-through frames and aggregates per queue, from the stimulus alone."""
    passes = []
    slots = {}
    seqs = {}
    aggregates = {qid: [] for qid in queues}
    for f in frames:
        raw = bytes(f)
        if len(raw) <= 64 or IPv6 not in f or IPv6ExtHdrSegmentRouting not in f:
            passes.append(raw)
            continue
        srh = f[IPv6ExtHdrSegmentRouting]
        da = f[IPv6].dst
        if not da.startswith(LOCAL_PREFIX):
            passes.append(raw)
            continue
        if not da.startswith(REDUCE_PREFIX):
            continue
        arg = int.from_bytes(raw[46:54], "big")
        qid, pid, seq = arg >> 56, (arg >> 50) & 0x3F, (arg >> 34) & 0xFFFF
        q = queues[qid]
        if norm(srh.addresses[srh.segleft]) != norm(da) or srh.segleft == 0 or srh.tag != q["epoch"]:
            continue
        if seqs.get((qid, pid), 0) != seq:
            raise SystemExit("stimulus has a sequence gap: q%d p%d seq %d" % (qid, pid, seq))
        seqs[(qid, pid)] = seq + 1
        hdr_len = 54 + 8 * (srh.len + 1)
        values, _ = lanes(q["type"], raw[hdr_len:])
        acc = slots.setdefault((qid, seq % q["slots"]), [])
        acc.append(values)
        if len(acc) == q["fanin"]:
            header = bytearray(raw[:hdr_len])
            header[57] = srh.segleft - 1
            header[38:54] = raw[62 + 16 * (srh.segleft - 1):62 + 16 * srh.segleft]
            aggregates[qid].append(bytes(header) + combine(q, acc))
            slots[(qid, seq % q["slots"])] = []
    return passes, aggregates


def credit_owner(raw, queues, errors):
    f = IPv6(raw[14:])
    for qid, q in queues.items():
        if norm(f.dst) in q["ret"]:
            record = raw[78:94]
            if struct.unpack(">HHI", record[:8]) != (qid, q["epoch"], q["batch"]) or record[8:] != bytes(8):
                errors.append("credit record %s" % record.hex())
            srh = f[IPv6ExtHdrSegmentRouting]
            if (raw[:6] != ETH_DST or raw[6:12] != ETH_SRC or norm(f.src) != norm(ENGINE_SRC) or
                    f.hlim != HOP_LIMIT or f.plen != 40 or srh.segleft != 0 or srh.tag != q["epoch"] or
                    norm(srh.addresses[0]) != norm(f.dst)):
                errors.append("credit packet header %s" % raw[:78].hex())
            return qid, q["ret"].index(norm(f.dst))
    return None


def tshark_fields(path):
    """Destination and Segments Left of every frame, as tshark decodes them."""
    if shutil.which("tshark") is None:
        raise RuntimeError("tshark is not installed")
    out = subprocess.run(["tshark", "-r", path, "-T", "fields", "-E", "separator=,", "-e", "ipv6.dst",
                          "-e", "ipv6.routing.segleft"], check=True, capture_output=True, text=True).stdout
    return [line.split(",") for line in out.splitlines()]


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--stimulus", required=True, help="input pcap; the commands are beside it (.cmds)")
    parser.add_argument("--out", required=True, help="output pcap of the testbench")
    args = parser.parse_args()
    errors = []
    queues = read_queues(args.stimulus[:-len(".pcap")] + ".cmds")
    passes, aggregates = expected(rdpcap(args.stimulus), queues)
    output = [bytes(p) for p in rdpcap(args.out)]
    got_pass = []
    got_agg = {qid: [] for qid in queues}
    credits = {}
    for raw in output:
        owner = None
        if len(raw) == 94 and raw[12:14] == b"\x86\xdd":
            owner = credit_owner(raw, queues, errors)
        if owner is not None:
            credits[owner] = credits.get(owner, 0) + 1
        elif raw in passes:
            got_pass.append(raw)
        else:
            qid = next((qid for qid, agg in aggregates.items() if raw in agg), None)
            if qid is None:
                errors.append("unexpected frame of %d bytes: %s" % (len(raw), raw[:64].hex()))
            else:
                got_agg[qid].append(raw)
    if got_pass != passes:
        errors.append("pass-through frames: %d of %d, or out of order" % (len(got_pass), len(passes)))
    for qid, q in queues.items():
        if got_agg[qid] != aggregates[qid]:
            errors.append("q%d: %d of %d aggregates, or out of order" % (qid, len(got_agg[qid]), len(aggregates[qid])))
        for p in range(q["fanin"]):
            want = len(aggregates[qid]) // q["batch"]
            if credits.get((qid, p), 0) != want:
                errors.append("q%d p%d: %d credit packets, expected %d" % (qid, p, credits.get((qid, p), 0), want))
    # second opinion: tshark must decode every frame as Scapy does
    try:
        fields = tshark_fields(args.out)
    except (RuntimeError, subprocess.CalledProcessError) as exc:
        errors.append("tshark: %s" % exc)
        fields = []
    if len(fields) != len(output):
        errors.append("tshark decoded %d frames of %d" % (len(fields), len(output)))
    for raw, row in zip(output, fields):
        if len(raw) <= 64 or raw[12:14] != b"\x86\xdd":
            continue
        pkt = IPv6(raw[14:])
        if norm(row[0]) != norm(pkt.dst):
            errors.append("tshark destination %s, Scapy %s" % (row[0], pkt.dst))
        if IPv6ExtHdrSegmentRouting in pkt and row[1] != str(pkt[IPv6ExtHdrSegmentRouting].segleft):
            errors.append("tshark Segments Left %s, Scapy %d" % (row[1], pkt[IPv6ExtHdrSegmentRouting].segleft))
    name = args.stimulus.rsplit("/", 1)[-1]
    if errors:
        print("FAIL check_pcap %s: %s" % (name, "; ".join(errors[:5])))
        return 1
    print("PASS check_pcap %s: %d pass-through, %d aggregates, %d credit packets" %
          (name, len(got_pass), sum(len(a) for a in got_agg.values()), sum(credits.values())))
    return 0


if __name__ == "__main__":
    sys.exit(main())
