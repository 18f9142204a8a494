#!/usr/bin/env python3
"""Print a counterexample of the admission equivalence check cycle by cycle."""

import sys
from pathlib import Path

COUNT_W = 13
QUEUE_INPUTS = ["queue_length", "queue_frames", "csr_reserve", "csr_class_limit"]
PAIRS = ["write", "drop", "copies", "charge", "pushout_valid", "pushout_queue", "held_cells",
         "held_entries", "max_queue", "max_key", "drop_valid", "drop_class", "drop_copies"]
EVENTS = [
    ("append", "replicator_queue_append_valid", ["replicator_queue_append_queue",
                                                 "replicator_queue_append_frame"]),
    ("repl_release", "replicator_admission_release_valid",
     ["replicator_admission_release_protected"]),
    ("free", "queue_admission_free_valid", ["queue_admission_free_record"]),
    ("counted", "queue_admission_pushout_counted", []),
    ("egress_resp", "queue_egress_response_valid", ["queue_egress_response_done",
                                                     "queue_egress_response_queue"]),
    ("pushout_resp", "queue_admission_response_valid", ["queue_admission_response_done",
                                                        "queue_admission_response_queue",
                                                        "queue_admission_response_frame"]),
    ("reserve_write", "csr_admission_reserve_valid", ["csr_admission_reserve_queue",
                                                      "csr_admission_reserve_value"]),
]


def read_vcd(path):
    """Values of the harness's own signals per solver step."""
    codes, widths, by_step = {}, {}, {}
    step_code = None
    step = None
    scope = []
    current = {}
    with open(path) as vcd:
        for line in vcd:
            words = line.split()
            if not words:
                continue
            if words[0] == "$scope":
                scope.append(words[2])
            elif words[0] == "$upscope":
                scope.pop()
            elif words[0] == "$var" and not scope and words[4] == "smt_step":
                step_code = words[3]
            elif words[0] == "$var" and scope == ["mlw_admission_equiv"]:
                codes[words[3]] = words[4]
                widths[words[4]] = int(words[2])
            elif words[0].startswith("#"):
                if step is not None:
                    by_step[step] = dict(current)
            elif words[0][0] == "b" and len(words) == 2 and words[1] == step_code:
                step = int(words[0][1:], 2)
            elif words[0][0] == "b" and len(words) == 2 and words[1] in codes:
                current[codes[words[1]]] = int(words[0][1:].replace("x", "0"), 2)
            elif words[0][0] in "01x" and words[0][1:] in codes:
                current[codes[words[0][1:]]] = 0 if words[0][0] != "1" else 1
    if step is not None:
        by_step[step] = dict(current)
    return [by_step[n] for n in sorted(by_step)], widths


def cell(value):
    port, first, last = value >> 29, (value >> 28) & 1, (value >> 27) & 1
    error, klass = (value >> 26) & 1, (value >> 23) & 7
    destinations, fill = (value >> 7) & 0xFFFF, value & 0x7F
    flags = ("F" if first else "-") + ("L" if last else "-") + ("E" if error else "-")
    return f"p{port} {flags} c{klass} d{destinations:x} f{fill}"


def split(value, width, item):
    return [(value >> (item * n)) & ((1 << item) - 1) for n in range(width // item)]


def main():
    if len(sys.argv) != 2:
        sys.exit("usage: trace.py TRACE.vcd")
    steps, widths = read_vcd(Path(sys.argv[1]))
    last = {}
    for number, values in enumerate(steps):
        get = values.get
        print(f"step {number}: reset_request {get('reset_request', 0)}, "
              f"s0 {'[' + cell(get('cell_s0_q', 0)) + ']' if get('valid_s0_q') else '-'}, "
              f"s1 {'[' + cell(get('cell_s1_q', 0)) + ']' if get('valid_s1_q') else '-'}, "
              f"fire {get('fire_s1', 0)}, buffer_ready {get('buffer_ready', 0)}, "
              f"grant {'[' + cell(get('grant_cell', 0)) + ']' if get('grant_taken') else '-'}")
        print(f"  free {get('buffer_free_cells', 0)}, free entries {get('queue_free_entries', 0)}, "
              f"pushout enable {get('csr_pushout_enable', 0)}, "
              f"pushout ready {get('queue_admission_pushout_ready', 0)}, "
              f"head valid {get('queue_head_valid', 0):b}")
        for name in QUEUE_INPUTS:
            if name in values and (number == 0 or values[name] != last.get(name)):
                print(f"  {name} {split(values[name], widths[name], COUNT_W)}")
        if "queue_head" in values and (number == 0 or values["queue_head"] != last.get("queue_head")):
            heads = split(values["queue_head"], widths["queue_head"], widths["queue_head"] // 8)
            print(f"  queue_head {[hex(h) for h in heads]}")
        for label, valid, fields in EVENTS:
            if get(valid):
                print(f"  {label}: " + ", ".join(f"{f} {get(f, 0):#x}" for f in fields))
        outputs = []
        for name in PAIRS:
            ref, rev = get("ref_" + name, 0), get("rev_" + name, 0)
            outputs.append(f"{name} {ref:#x}" if ref == rev else f"{name} {ref:#x}/{rev:#x} DIFFERS")
        print("  outputs " + ", ".join(outputs))
        last = values
    return 0


if __name__ == "__main__":
    sys.exit(main())
