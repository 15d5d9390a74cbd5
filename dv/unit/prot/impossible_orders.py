#!/usr/bin/env python3
"""Writes the orders of lvr_prot fault classes that can never fire as played."""
import itertools
import sys

CLASSES = ["phase_oc", "total_oc", "ov", "uv", "ot", "vin_uv", "lof"]
SWITCHING_ONLY = {"phase_oc", "total_oc", "uv", "lof"}
TITLE = {"phase_oc": "phase overcurrent", "total_oc": "total overcurrent", "uv": "undervoltage",
         "lof": "loss of feedback"}

RULES = {
    "stopped": "one cycle after any class fires the rail is in SHUTDOWN, WAIT or LATCHED, "
               "where {0} is never judged",
    "lof_sample": "overvoltage one cycle after loss of feedback needs an error sample in the "
                  "cycle before loss of feedback fires, and that sample restarts its count",
}


def rule_of(order):
    """Rule that makes an order with one-cycle gaps impossible, or None."""
    for later in order[1:]:
        if later in SWITCHING_ONLY:
            return RULES["stopped"].format(TITLE[later])
    for first, second in zip(order, order[1:]):
        if first == "lof" and second == "ov":
            return RULES["lof_sample"]
    return None


def main():
    lines = ["# Orders of fault classes that lvr_prot never fires with one-cycle gaps,",
             "# written by dv/unit/prot/impossible_orders.py: the group and cover point",
             "# as make coverage names them, then the rule"]
    for size in (2, 3):
        for order in itertools.permutations(CLASSES, size):
            rule = rule_of(order)
            if rule:
                lines.append(f"lvr_prot_orders cp_order_{'-'.join(order)}_one  {rule}")
    sys.stdout.write("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
