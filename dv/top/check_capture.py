#!/usr/bin/env python3
"""Match the BTH fields that tshark decoded with the reference model's packet log."""

import argparse
import csv
import sys
from collections import defaultdict

RESPONSES = {0x0D, 0x0E, 0x0F, 0x10, 0x11, 0x12}
RETH = {0x06, 0x0A, 0x0B, 0x0C}
READ_REQUEST = 0x0C
ACKNOWLEDGE = 0x11
ATOMIC_ACK = 0x12
CNP = 0x81
READ_FIRST, READ_MIDDLE, READ_LAST, READ_ONLY = 0x0D, 0x0E, 0x0F, 0x10
WITH_AETH = {READ_FIRST, READ_LAST, READ_ONLY, ATOMIC_ACK}

# Opcodes a read response may have when the Read is restarted inside its range,
# by the opcode of the first transmission at the same PSN
REREAD = {READ_FIRST: {READ_FIRST}, READ_MIDDLE: {READ_FIRST, READ_MIDDLE},
          READ_LAST: {READ_LAST, READ_ONLY}, READ_ONLY: {READ_ONLY}, ATOMIC_ACK: {ATOMIC_ACK}}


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


def read_range(row):
    """PSNs of a Read request's responses, or None when the log gives no PMTU."""
    pmtu = number(row.get("pmtu", "0"))
    if pmtu == 0:
        return None
    length = number(row["reth_dmalen"])
    packets = max(1, (length + pmtu - 1) // pmtu)
    first = number(row["psn"])
    return first, (first + packets - 1) & 0xFFFFFF, pmtu


def restarted_read(reads, psn):
    """The request a requester sends when it restarts a Read inside its range at this PSN."""
    for row in reads:
        span = read_range(row)
        if span is None:
            continue
        first, last, pmtu = span
        offset = (psn - first) & 0xFFFFFF
        if psn != first and psn_le(first, psn) and psn_le(psn, last):
            want = dict(row)
            want["psn"] = str(psn)
            want["reth_va"] = str(number(row["reth_va"]) + offset * pmtu)
            want["reth_dmalen"] = str(number(row["reth_dmalen"]) - offset * pmtu)
            return want
    return None


def check_resent_requests(expected, requests, fields, errors):
    """Every request must be the model's packet at its PSN, or a Read restarted inside the
    model's range, and every model packet must be sent."""
    for key in sorted(set(expected) | set(requests)):
        by_psn = {number(w["psn"]): w for w in expected.get(key, [])}
        reads = [w for w in expected.get(key, []) if number(w["opcode"]) == READ_REQUEST]
        sent = set()
        for g in requests.get(key, []):
            psn = number(g["psn"])
            w = by_psn.get(psn) or restarted_read(reads, psn)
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


def is_nak(row):
    return number(row["opcode"]) == ACKNOWLEDGE and number(row["syndrome"]) >> 5 != 0


def check_msn(key, row, msn_at, top_msn, errors):
    """An AETH of a read response or Atomic Acknowledge counts its own request and no more
    than the responder has seen."""
    psn = number(row["psn"])
    msn = number(row["msn"])
    low = msn_at.get(key + (psn,))
    high = top_msn.get(key)
    if low is not None and not psn_le(low, msn):
        errors.append("frame %s: op %#x PSN %#x MSN %d, below the model's %d" % (
            row["number"], number(row["opcode"]), psn, msn, low))
    if high is not None and not psn_le(msn, high):
        errors.append("frame %s: op %#x PSN %#x MSN %d, above the model's last %d" % (
            row["number"], number(row["opcode"]), psn, msn, high))


def check_responses(model_responses, data_responses, msn_at, top_msn, recovery, errors):
    """Read responses and Atomic Acknowledges: exactly the model's in order on a clean link;
    after recovery each must be one the model sent, possibly from a restarted Read, and each
    of the model's must appear."""
    for key in sorted(set(model_responses) | set(data_responses)):
        want = [w for w in model_responses.get(key, []) if not is_nak(w)]
        got = data_responses.get(key, [])
        for g in got:
            if number(g["opcode"]) in WITH_AETH:
                check_msn(key, g, msn_at, top_msn, errors)
                if number(g["syndrome"]) >> 5 != 0:
                    errors.append("frame %s: response syndrome %#x" % (g["number"], number(g["syndrome"])))
        if not recovery:
            if len(want) != len(got):
                errors.append("%s QP %#x: %d read responses and Atomic Acknowledges, model has %d" % (
                    key[0], key[1], len(got), len(want)))
            for w, g in zip(want, got):
                if (number(w["opcode"]), number(w["psn"])) != (number(g["opcode"]), number(g["psn"])):
                    errors.append("%s QP %#x frame %s: op %#x PSN %#x, model op %#x PSN %#x" % (
                        key[0], key[1], g["number"], number(g["opcode"]), number(g["psn"]),
                        number(w["opcode"]), number(w["psn"])))
                    break
            continue
        by_psn = {}
        for w in want:
            by_psn.setdefault(number(w["psn"]), set()).add(number(w["opcode"]))
        seen = set()
        for g in got:
            psn = number(g["psn"])
            allowed = set()
            for op in by_psn.get(psn, ()):
                allowed |= REREAD[op]
            if number(g["opcode"]) not in allowed:
                errors.append("%s QP %#x frame %s: op %#x at PSN %#x is no response of the model" % (
                    key[0], key[1], g["number"], number(g["opcode"]), psn))
            seen.add(psn)
        missing = set(by_psn) - seen
        if missing:
            errors.append("%s QP %#x: %d model responses never sent, first PSN %#x" % (
                key[0], key[1], len(missing), min(missing)))


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("capture_csv", help="fields written by pcap_check.py --csv")
    parser.add_argument("model_csv", help="request packets the model sent")
    parser.add_argument("ack_csv", help="MSN after each request PSN, by responder")
    parser.add_argument("--allow-recovery", action="store_true",
                        help="accept resent requests, NAKs and RNR NAKs, as after a dropped frame")
    parser.add_argument("--direction", action="append",
                        help="judge only frames in this direction (repeatable), as against a scripted peer")
    args = parser.parse_args()

    # Read the three tables
    try:
        captured = list(csv.DictReader(open(args.capture_csv)))
        model = list(csv.DictReader(open(args.model_csv)))
        acks = list(csv.DictReader(open(args.ack_csv)))
    except OSError as error:
        fail(str(error))
    print("check_capture: %d captured frames, %d model packets" % (len(captured), len(model)))

    if args.direction:
        captured = [r for r in captured if r["direction"] in args.direction]
        if not captured:
            fail("no captured frame in direction %s" % " or ".join(args.direction))
        model = [r for r in model if r["direction"] in args.direction]
        acks = [r for r in acks if r["direction"] in args.direction]
    expected = defaultdict(list)
    model_responses = defaultdict(list)
    for row in model:
        key = (row["direction"], number(row["dqpn"]))
        if number(row["opcode"]) in RESPONSES:
            model_responses[key].append(row)
        else:
            expected[key].append(row)
    msn_at = {}
    last_psn = {}
    top_msn = {}
    for row in acks:
        key = (row["direction"], number(row["dqpn"]))
        msn_at[key + (number(row["psn"]),)] = number(row["msn"])
        if key not in top_msn or psn_le(top_msn[key], number(row["msn"])):
            top_msn[key] = number(row["msn"])
        if number(row["last"]):
            last_psn[key] = (number(row["psn"]), number(row["msn"]))

    # Sort captured frames into requests and acknowledgements per flow
    requests = defaultdict(list)
    responses = defaultdict(list)
    data_responses = defaultdict(list)
    errors = []
    cnps = 0
    for row in captured:
        if row["opcode"] == "":
            errors.append("frame %s is not RoCEv2" % row["number"])
            continue

        # Leave CNPs to the congestion tests, which count them against the marks sent
        if number(row["opcode"]) == CNP:
            cnps += 1
            continue
        if row["fate"] not in ("pass", "", "held") and not args.allow_recovery:
            errors.append("frame %s has fate %s on a clean link" % (row["number"], row["fate"]))
        key = (row["direction"], number(row["dqpn"]))
        if number(row["opcode"]) == ACKNOWLEDGE:
            responses[key].append(row)
        elif number(row["opcode"]) in RESPONSES:
            data_responses[key].append(row)
        else:
            requests[key].append(row)

    # Requests must be exactly the model's, in order
    fields = ["opcode", "psn", "ackreq", "se"]
    if args.allow_recovery:
        check_resent_requests(expected, requests, fields, errors)
    else:
        check_requests(expected, requests, fields, errors)

    # Read responses and Atomic Acknowledges against the model's
    check_responses(model_responses, data_responses, msn_at, top_msn, args.allow_recovery, errors)

    # Every ACK carries the MSN the responder had at its PSN, in PSN order. A NAK the model
    # predicts is matched by PSN and syndrome.
    ack_count = 0
    for key, rows in sorted(responses.items()):
        previous = None
        model_naks = [(number(w["psn"]), number(w["syndrome"])) for w in model_responses.get(key, []) if is_nak(w)]
        for row in rows:
            opcode = number(row["opcode"])
            syndrome = number(row["syndrome"])
            psn = number(row["psn"])
            msn = number(row["msn"])
            if syndrome >> 5 != 0 and (psn, syndrome) in model_naks:
                model_naks.remove((psn, syndrome))
                continue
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
        for row in data_responses.get(key, []):
            if number(row["opcode"]) in (READ_LAST, READ_ONLY, ATOMIC_ACK) and (
                    previous is None or psn_le(previous, number(row["psn"]))):
                previous = number(row["psn"])
        if model_naks:
            errors.append("%s QP %#x: %d NAKs of the model never sent, first PSN %#x" % (
                key[0], key[1], len(model_naks), model_naks[0][0]))
        if key in last_psn and previous != last_psn[key][0]:
            errors.append("%s QP %#x: last ACK PSN %s, last request PSN %#x" % (
                key[0], key[1], "none" if previous is None else "%#x" % previous, last_psn[key][0]))
    for key in last_psn:
        if key not in responses and key not in data_responses:
            errors.append("%s QP %#x: no ACK at all" % key)
    for key in model_responses:
        if key not in responses and any(is_nak(w) for w in model_responses[key]):
            errors.append("%s QP %#x: the model's NAK was never sent" % key)

    responses_logged = sum(len(v) for v in model_responses.values())
    print("check_capture: %d read responses, Atomic Acknowledges and NAKs in the model, %d captured" % (
        responses_logged, sum(len(v) for v in data_responses.values())))

    model_requests = [r for rows in expected.values() for r in rows]
    ackreq = sum(number(r["ackreq"]) for r in model_requests)
    print("check_capture: %d flows, %d ACKs for %d requests with AckReq and %d without, %d CNPs left out" % (
        len(requests), ack_count, ackreq, len(model_requests) - ackreq, cnps))
    for error in errors[:20]:
        print("check_capture: %s" % error)
    if errors:
        fail("%d problems" % len(errors))
    print("check_capture: PASSED")


if __name__ == "__main__":
    main()
