#!/usr/bin/env python3
# Wire RC for the flow's parasitic estimates, fitted to the OpenRCX extraction of a routed run.
import collections
import re
import sys

import numpy as np

LAYERS = ["Metal1", "Metal2", "Metal3", "Metal4", "Metal5", "TopMetal1", "TopMetal2"]
VIAS = ["Via1", "Via2", "Via3", "Via4", "TopVia1", "TopVia2"]


def fail(message):
    sys.exit(f"rc_fit.py: {message}")


def read_def(path):
    lengths = collections.defaultdict(collections.Counter)
    vias = collections.defaultdict(collections.Counter)
    dbu = None
    net = None
    in_nets = False
    with open(path) as f:
        for line in f:
            text = line.strip()
            match = re.match(r"UNITS DISTANCE MICRONS (\d+)", text)
            if match:
                dbu = float(match.group(1))
            if text.startswith("NETS "):
                in_nets = True
                continue
            if text.startswith("END NETS"):
                break
            if not in_nets:
                continue
            match = re.match(r"- (\S+)", text)
            if match:
                net = match.group(1).replace("\\", "")
                continue
            match = re.search(r"(?:ROUTED|NEW) (\S+) (.*)", text)
            if not match or "RECT" in match.group(2) or "VIRTUAL" in match.group(2):
                continue
            layer, rest = match.groups()
            previous = None
            for x, y in re.findall(r"\(\s*(\S+)\s+(\S+)(?:\s+\S+)?\s*\)", rest):
                if previous is None:
                    point = (float(x), float(y))
                else:
                    point = (previous[0] if x == "*" else float(x), previous[1] if y == "*" else float(y))
                    lengths[net][layer] += (abs(point[0] - previous[0]) + abs(point[1] - previous[1])) / dbu
                previous = point
            for word in re.sub(r"\([^)]*\)", " ", rest).split():
                name = word.split("_")[0]
                if name in VIAS:
                    vias[net][name] += 1
    if dbu is None or not lengths:
        fail(f"no routed nets in {path}")
    return lengths, vias


def read_spef(path):
    names = {}
    cap = {}
    res = collections.Counter()
    section = None
    net = None
    with open(path) as f:
        for line in f:
            words = line.split()
            if line.startswith("*NAME_MAP"):
                section = "map"
            elif line.startswith("*D_NET"):
                net = names.get(words[1], words[1]).replace("\\", "")
                cap[net] = float(words[2])
                section = None
            elif line.startswith("*RES"):
                section = "res"
            elif line.startswith("*"):
                if section == "map" and len(words) == 2:
                    names[words[0]] = words[1]
                elif section != "map":
                    section = None
            elif section == "res" and len(words) == 4:
                res[net] += float(words[3])
    if not cap:
        fail(f"no nets in {path}")
    return cap, res


def read_lengths(path):
    lengths = {}
    kinds = {}
    with open(path) as f:
        for line in f:
            name, length, kind = line.split()
            lengths[name.replace("\\", "")] = float(length)
            kinds[name.replace("\\", "")] = kind
    if not lengths:
        fail(f"no nets in {path}")
    return lengths, kinds


def main():
    if len(sys.argv) != 5:
        fail("usage: rc_fit.py 6_final.def 6_final.spef placement_lengths grt_lengths")
    routed, vias = read_def(sys.argv[1])
    cap, res = read_spef(sys.argv[2])
    placed, kinds = read_lengths(sys.argv[3])
    global_routed, _ = read_lengths(sys.argv[4])
    nets = [n for n in cap if sum(routed[n].values()) > 0 and n in placed and n in global_routed]
    if len(nets) < 100:
        fail(f"only {len(nets)} nets are in all four files")

    # PER LAYER
    # Extracted capacitance and resistance of each net against its routed
    # length per layer and its vias, in pF and kOhm per um.
    total = collections.Counter()
    for n in nets:
        total.update(routed[n])
    layers = [layer for layer in LAYERS if total[layer] > 0.001 * sum(total.values())]
    via_total = collections.Counter()
    for n in nets:
        via_total.update(vias[n])
    via_layers = [via for via in VIAS if via_total[via] >= 10]
    lengths = np.array([[routed[n][layer] for layer in layers] for n in nets])
    counts = np.array([[vias[n][via] for via in via_layers] for n in nets])
    layer_cap = np.linalg.lstsq(lengths, np.array([cap[n] for n in nets]), rcond=None)[0]
    fit = np.linalg.lstsq(np.hstack([lengths, counts]), np.array([res[n] for n in nets]) * 1e-3, rcond=None)[0]
    layer_res, via_res = fit[: len(layers)], fit[len(layers):]
    if min(layer_cap) <= 0 or min(fit) <= 0:
        fail("a fitted value is not positive")

    # ESTIMATED LENGTHS
    # Global routing counts whole routing cells, so its lengths are scaled to
    # the routed ones. Placement estimates have no layers and take the
    # extracted totals per um of their own length.
    grt_scale = lengths.sum() / sum(global_routed[n] for n in nets)
    wire = {}
    for kind in ("SIGNAL", "CLOCK"):
        group = [i for i, n in enumerate(nets) if kinds[n] == kind]
        if not group:
            fail(f"no {kind.lower()} nets")
        placed_length = sum(placed[nets[i]] for i in group)
        wire[kind] = (
            (lengths[group] @ layer_res).sum() / placed_length,
            sum(cap[nets[i]] for i in group) / placed_length,
        )

    print(f"# Generated by syn/rc_fit.py from {' '.join(sys.argv[1:])}.")
    print("source [file join $::env(PLATFORM_DIR) setRC.tcl]")
    for layer, r, c in zip(layers, layer_res, layer_cap):
        print(f"set_layer_rc -layer {layer} -resistance {r * grt_scale:.4e} -capacitance {c * grt_scale:.4e}")
    for via, r in zip(via_layers, via_res):
        print(f"set_layer_rc -via {via} -resistance {r:.4e}")
    print(f"set_wire_rc -signal -resistance {wire['SIGNAL'][0]:.4e} -capacitance {wire['SIGNAL'][1]:.4e}")
    print(f"set_wire_rc -clock -resistance {wire['CLOCK'][0]:.4e} -capacitance {wire['CLOCK'][1]:.4e}")
    print(f"# nets {len(nets)}, routed / global route length {grt_scale:.3f}", file=sys.stderr)


main()
