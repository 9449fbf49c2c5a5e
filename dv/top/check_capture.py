#!/usr/bin/env python3
"""Match the BTH fields that tshark decoded with the reference model's packet log."""

import argparse
import csv
import sys
from collections import defaultdict

RESPONSES = {0x0D, 0x0E, 0x0F, 0x10, 0x11, 0x12}
RETH = {0x06, 0x0A, 0x0B, 0x0C}


def number(text):
    text = text.strip()
    if text in ("True", "true"):
        return 1
    if text in ("False", "false", ""):
        return 0
    return int(text, 0)


def psn_le(a, b):
    return ((b - a) & 0xFFFFFF) < 0x800000


def fail(message):
    print("check_capture: FAILED: %s" % message)
    sys.exit(1)


def check_requests(expected, requests, fields, errors):
    """Requests must be exactly the model's, in order."""
    for key in sorted(set(expected) | set(requests)):
        want = expected.get(key, [])
        got = requests.get(key, [])
        if len(want) != len(got):
            errors.append("%s QP %#x: %d requests, model has %d" % (key[0], key[1], len(got), len(want)))
        for index, (w, g) in enumerate(zip(want, got)):
            diffs = [f for f in fields if number(w[f]) != number(g[f])]
            if number(w["opcode"]) in RETH:
                diffs += [f for f in ("reth_va", "reth_rkey", "reth_dmalen")
                          if number(w[f]) != number(g[f])]
            if diffs:
                errors.append("%s QP %#x request %d (frame %s): %s differ, model %s, capture %s" % (
                    key[0], key[1], index, g["number"], "/".join(diffs),
                    "/".join(w[f] for f in diffs), "/".join(g[f] for f in diffs)))
                break


def check_resent_requests(expected, requests, fields, errors):
    """Every request must be the model's packet at its PSN, and every model packet must be sent."""
    for key in sorted(set(expected) | set(requests)):
        by_psn = {number(w["psn"]): w for w in expected.get(key, [])}
        sent = set()
        for g in requests.get(key, []):
            psn = number(g["psn"])
            w = by_psn.get(psn)
            if w is None:
                errors.append("%s QP %#x frame %s: request PSN %#x is not in the model" % (
                    key[0], key[1], g["number"], psn))
                continue
            diffs = [f for f in fields if number(w[f]) != number(g[f])]
            if number(w["opcode"]) in RETH:
                diffs += [f for f in ("reth_va", "reth_rkey", "reth_dmalen")
                          if number(w[f]) != number(g[f])]
            if diffs:
                errors.append("%s QP %#x frame %s: %s differ, model %s, capture %s" % (
                    key[0], key[1], g["number"], "/".join(diffs),
                    "/".join(w[f] for f in diffs), "/".join(g[f] for f in diffs)))
            sent.add(psn)
        missing = set(by_psn) - sent
        if missing:
            errors.append("%s QP %#x: %d model requests never sent, first PSN %#x" % (
                key[0], key[1], len(missing), min(missing)))


def check_nak(key, row, msn_at, errors):
    """A NAK names the expected PSN and carries the MSN of the request before it."""
    psn = number(row["psn"])
    msn = number(row["msn"])
    before = key + ((psn - 1) & 0xFFFFFF,)
    if key + (psn,) not in msn_at:
        errors.append("frame %s: NAK PSN %#x was never requested" % (row["number"], psn))
    elif before in msn_at and msn_at[before] != msn:
        errors.append("frame %s: NAK PSN %#x MSN %d, model MSN %d before it" % (
            row["number"], psn, msn, msn_at[before]))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("capture_csv", help="fields written by pcap_check.py --csv")
    parser.add_argument("model_csv", help="request packets the model sent")
    parser.add_argument("ack_csv", help="MSN after each request PSN, by responder")
    parser.add_argument("--allow-recovery", action="store_true",
                        help="accept resent requests, NAKs and RNR NAKs, as after a dropped frame")
    args = parser.parse_args()

    # Read the three tables
    try:
        captured = list(csv.DictReader(open(args.capture_csv)))
        model = list(csv.DictReader(open(args.model_csv)))
        acks = list(csv.DictReader(open(args.ack_csv)))
    except OSError as error:
        fail(str(error))
    print("check_capture: %d captured frames, %d model requests" % (len(captured), len(model)))

    expected = defaultdict(list)
    for row in model:
        expected[(row["direction"], number(row["dqpn"]))].append(row)
    msn_at = {}
    last_psn = {}
    for row in acks:
        key = (row["direction"], number(row["dqpn"]))
        msn_at[key + (number(row["psn"]),)] = number(row["msn"])
        if number(row["last"]):
            last_psn[key] = (number(row["psn"]), number(row["msn"]))

    # Sort captured frames into requests and acknowledgements per flow
    requests = defaultdict(list)
    responses = defaultdict(list)
    errors = []
    for row in captured:
        if row["opcode"] == "":
            errors.append("frame %s is not RoCEv2" % row["number"])
            continue
        if row["fate"] not in ("pass", "") and not args.allow_recovery:
            errors.append("frame %s has fate %s on a clean link" % (row["number"], row["fate"]))
        key = (row["direction"], number(row["dqpn"]))
        if number(row["opcode"]) in RESPONSES:
            responses[key].append(row)
        else:
            requests[key].append(row)

    # Requests must be exactly the model's, in order
    fields = ["opcode", "psn", "ackreq", "se"]
    if args.allow_recovery:
        check_resent_requests(expected, requests, fields, errors)
    else:
        check_requests(expected, requests, fields, errors)

    # Every ACK carries the MSN the responder had at its PSN, in PSN order
    ack_count = 0
    for key, rows in sorted(responses.items()):
        previous = None
        for row in rows:
            opcode = number(row["opcode"])
            syndrome = number(row["syndrome"])
            psn = number(row["psn"])
            msn = number(row["msn"])
            if args.allow_recovery and opcode == 0x11 and (syndrome == 0x60 or syndrome >> 5 == 1):
                check_nak(key, row, msn_at, errors)
                continue
            if opcode != 0x11 or syndrome >> 5 != 0:
                errors.append("frame %s: response opcode %#x syndrome %#x on a clean link" % (
                    row["number"], opcode, syndrome))
                continue
            ack_count += 1
            if key + (psn,) not in msn_at:
                errors.append("frame %s: ACK PSN %#x was never requested on %s QP %#x" % (
                    row["number"], psn, key[0], key[1]))
            elif msn_at[key + (psn,)] != msn:
                errors.append("frame %s: ACK PSN %#x MSN %d, model MSN %d" % (
                    row["number"], psn, msn, msn_at[key + (psn,)]))
            if previous is not None and not psn_le(previous, psn) and not args.allow_recovery:
                errors.append("frame %s: ACK PSN %#x after %#x" % (row["number"], psn, previous))
            previous = psn
        if key in last_psn and previous != last_psn[key][0]:
            errors.append("%s QP %#x: last ACK PSN %s, last request PSN %#x" % (
                key[0], key[1], "none" if previous is None else "%#x" % previous, last_psn[key][0]))
    for key in last_psn:
        if key not in responses:
            errors.append("%s QP %#x: no ACK at all" % key)

    ackreq = sum(number(r["ackreq"]) for r in model)
    print("check_capture: %d flows, %d ACKs for %d requests with AckReq and %d without" % (
        len(requests), ack_count, ackreq, len(model) - ackreq))
    for error in errors[:20]:
        print("check_capture: %s" % error)
    if errors:
        fail("%d problems" % len(errors))
    print("check_capture: PASSED")


if __name__ == "__main__":
    main()
