#!/usr/bin/env python3
# Router violation classes at the RAM macros

import argparse
import collections
import re
import sys

TOUCH = 0.005
SUPPLIES = ("VDD", "VSS")

# Orientations as DEF names them, with their LEF synonyms
ORIENTS = {"N": "R0", "S": "R180", "W": "R90", "E": "R270",
           "FN": "MY", "FS": "MX", "FW": "MX90", "FE": "MY90"}


def fail(message):
    print(f"drc_classes: {message}", file=sys.stderr)
    sys.exit(1)


def read_lef_macros(paths):
    macros = {}
    for path in paths:
        text = open(path).read()
        for match in re.finditer(r"^MACRO (\S+)(.*?)^END \1", text, re.S | re.M):
            name, body = match.group(1), match.group(2)
            size = re.search(r"SIZE ([\d.]+) BY ([\d.]+)", body)
            shapes = []

            # Pins and rails
            for pin in re.finditer(r"PIN (\S+)(.*?)END \1", body, re.S):
                pin_name = pin.group(1)
                kind = "rail" if pin_name in SUPPLIES else "pin"
                for layer, rects in re.findall(r"LAYER (\S+) ;((?:\s*RECT[^;]*;)+)", pin.group(2)):
                    for rect in re.findall(r"RECT ([^;]*);", rects):
                        shapes.append((kind, pin_name, layer, tuple(map(float, rect.split()))))

            # Obstructions
            obs = re.search(r"OBS(.*?)END", body, re.S)
            if obs:
                for layer, rects in re.findall(r"LAYER (\S+) ;((?:\s*RECT[^;]*;)+)", obs.group(1)):
                    for rect in re.findall(r"RECT ([^;]*);", rects):
                        shapes.append(("obstruction", "", layer, tuple(map(float, rect.split()))))
            macros[name] = (float(size.group(1)), float(size.group(2)), shapes)
    return macros


def place(rect, orient, width, height, x, y):
    x1, y1, x2, y2 = rect
    corners = [(x1, y1), (x2, y2)]
    if orient == "N":
        moved = corners
    elif orient == "S":
        moved = [(width - a, height - b) for a, b in corners]
    elif orient == "FN":
        moved = [(width - a, b) for a, b in corners]
    elif orient == "FS":
        moved = [(a, height - b) for a, b in corners]
    elif orient == "W":
        moved = [(height - b, a) for a, b in corners]
    elif orient == "E":
        moved = [(b, width - a) for a, b in corners]
    elif orient == "FW":
        moved = [(b, a) for a, b in corners]
    else:
        moved = [(height - b, width - a) for a, b in corners]
    xs = [a + x for a, _ in moved]
    ys = [b + y for _, b in moved]
    return (min(xs), min(ys), max(xs), max(ys))


def read_def(path, macros):
    units = 1000.0
    placed = []
    vias = {}
    supply = []
    signal_vias = []
    section = None
    net = None
    statement = ""
    with open(path) as handle:
        for line in handle:
            if line.startswith("UNITS DISTANCE MICRONS"):
                units = float(line.split()[3])
            if line.startswith("DIEAREA"):
                numbers = list(map(float, re.findall(r"-?\d+", line)))
                die = tuple(value / units for value in numbers)
            for name in ("VIAS", "COMPONENTS", "SPECIALNETS", "NETS"):
                if line.startswith(name + " "):
                    section = name
            if line.startswith("END "):
                section = None
                continue
            if section is None:
                continue
            statement += line
            if not line.rstrip().endswith(";"):
                continue
            text, statement = statement, ""

            # Via definitions of the design
            if section == "VIAS":
                match = re.match(r"\s*- (\S+)", text)
                if not match:
                    continue
                rects = [(layer, tuple(float(v) / units for v in coords))
                         for layer, *coords in re.findall(
                             r"RECT (\S+) \( (-?\d+) (-?\d+) \) \( (-?\d+) (-?\d+) \)", text)]
                rule = re.search(r"CUTSIZE (\d+) (\d+).*LAYERS (\S+) (\S+) (\S+).*CUTSPACING (\d+) (\d+)"
                                 r".*ENCLOSURE (\d+) (\d+) (\d+) (\d+).*ROWCOL (\d+) (\d+)", text)
                if rule:
                    cut_x, cut_y = float(rule.group(1)) / units, float(rule.group(2)) / units
                    bottom, cut, top = rule.group(3), rule.group(4), rule.group(5)
                    space_x, space_y = float(rule.group(6)) / units, float(rule.group(7)) / units
                    enclosure = [float(rule.group(i)) / units for i in range(8, 12)]
                    rows, columns = int(rule.group(12)), int(rule.group(13))
                    span_x = columns * cut_x + (columns - 1) * space_x
                    span_y = rows * cut_y + (rows - 1) * space_y
                    rects = [(cut, (-span_x / 2, -span_y / 2, span_x / 2, span_y / 2)),
                             (bottom, (-span_x / 2 - enclosure[0], -span_y / 2 - enclosure[1],
                                       span_x / 2 + enclosure[0], span_y / 2 + enclosure[1])),
                             (top, (-span_x / 2 - enclosure[2], -span_y / 2 - enclosure[3],
                                    span_x / 2 + enclosure[2], span_y / 2 + enclosure[3]))]
                vias[match.group(1)] = rects

            # Macros and their shapes
            elif section == "COMPONENTS":
                match = re.match(r"\s*- (\S+) (\S+) .*\+ (?:FIXED|PLACED|FIRM) \( (-?\d+) (-?\d+) \) (\S+)", text, re.S)
                if match and match.group(2) in macros:
                    name, master = match.group(1), match.group(2)
                    x, y = float(match.group(3)) / units, float(match.group(4)) / units
                    orient = match.group(5)
                    width, height, shapes = macros[master]
                    if orient in ("W", "E", "FW", "FE"):
                        box = (x, y, x + height, y + width)
                    else:
                        box = (x, y, x + width, y + height)
                    placed.append({
                        "name": name, "master": master, "orient": orient, "box": box,
                        "shapes": [(kind, pin, layer, place(rect, orient, width, height, x, y))
                                   for kind, pin, layer, rect in shapes]})

            # Supply straps and vias
            elif section == "SPECIALNETS":
                match = re.match(r"\s*- (\S+)", text)
                if match:
                    net = match.group(1)
                for segment in re.split(r"\+ ROUTED|\bNEW\b", text)[1:]:
                    path = re.match(r"\s*(\S+) (\d+)(.*)", segment, re.S)
                    if not path:
                        continue
                    layer, width = path.group(1), float(path.group(2)) / units
                    points = re.findall(r"\( (-?\d+|\*) (-?\d+|\*)(?: -?\d+)? \)", path.group(3))
                    via = re.search(r"\)\s+(\S+)\s*$", path.group(3).split(";")[0].strip())
                    coords = []
                    for px, py in points:
                        px = coords[-1][0] if px == "*" else float(px) / units
                        py = coords[-1][1] if py == "*" else float(py) / units
                        coords.append((px, py))
                    if len(coords) == 2:
                        (ax, ay), (bx, by) = coords
                        half = width / 2
                        if ay == by:
                            rect = (min(ax, bx) - (0 if "STRIPE" in segment else half), ay - half,
                                    max(ax, bx) + (0 if "STRIPE" in segment else half), ay + half)
                        else:
                            rect = (ax - half, min(ay, by), ax + half, max(ay, by))
                        supply.append(("strap", net, layer, rect))
                    elif len(coords) == 1 and via and via.group(1) in vias:
                        cx, cy = coords[0]
                        for via_layer, (x1, y1, x2, y2) in vias[via.group(1)]:
                            kind = "supply via" if via_layer.startswith("V") else "via pad"
                            supply.append((kind, net, via_layer, (cx + x1, cy + y1, cx + x2, cy + y2)))
            # Vias of signal nets that drop from M5 onto M4
            elif section == "NETS":
                for x, y in re.findall(r"M4 \( (-?\d+) (-?\d+) \) VIA45", text):
                    signal_vias.append((float(x) / units, float(y) / units))
    return die, placed, supply, signal_vias


def read_violations(path):
    violations = []
    text = open(path).read()
    pattern = (r"violation type: (.*?)\n\s*srcs:(.*?)\n(?:\s*comment:.*?\n)?\s*bbox = \(\s*([-\d.]+),\s*([-\d.]+)\s*\)"
               r" - \(\s*([-\d.]+),\s*([-\d.]+)\s*\) on Layer (\S+)")
    for match in re.finditer(pattern, text):
        sources = match.group(2).split()
        violations.append({
            "type": match.group(1).strip(),
            "nets": [source.split(":", 1)[1] for source in sources if source.startswith("net:")],
            "others": [source for source in sources if not source.startswith("net:")],
            "box": tuple(float(match.group(i)) for i in range(3, 7)),
            "layer": match.group(7)})
    count = len(re.findall(r"violation type:", text))
    if count != len(violations):
        fail(f"{path}: parsed {len(violations)} of {count} violations")
    return violations


def near(a, b, margin=TOUCH):
    return a[0] <= b[2] + margin and b[0] <= a[2] + margin and a[1] <= b[3] + margin and b[1] <= a[3] + margin


def cut_and_metal(layer):
    if layer.startswith("V"):
        number = int(layer[1:])
        return {layer, f"M{number}", f"M{number + 1}"}
    return {layer}


def pin_edge(macro):
    pins = [rect for kind, _, _, rect in macro["shapes"] if kind == "pin"]
    box = macro["box"]
    sides = {"left": min(rect[0] for rect in pins) - box[0],
             "right": box[2] - max(rect[2] for rect in pins),
             "bottom": min(rect[1] for rect in pins) - box[1],
             "top": box[3] - max(rect[3] for rect in pins)}
    return min(sides, key=sides.get)


def classify(violation, placed, supply):
    box, layer = violation["box"], violation["layer"]
    layers = cut_and_metal(layer)
    signal = [net for net in violation["nets"] if net not in SUPPLIES]
    power = [net for net in violation["nets"] if net in SUPPLIES]

    # Nearest macro and where the violation lies against it
    macro = None
    for candidate in placed:
        x1, y1, x2, y2 = candidate["box"]
        if near(box, (x1 - 1.0, y1 - 1.0, x2 + 1.0, y2 + 1.0), 0):
            macro = candidate
            break
    objects = []
    for _ in signal:
        objects.append("signal wire")
    macro_shapes = macro["shapes"] if macro else []

    # Supply nets: a rail of the macro, or the grid's strap or via
    for net in power:
        if any(kind == "rail" and pin == net and shape_layer in layers and near(box, rect)
               for kind, pin, shape_layer, rect in macro_shapes):
            if any(kind == "supply via" and supply_net == net and shape_layer in layers and near(box, rect)
                   for kind, supply_net, shape_layer, rect in supply):
                objects.append("macro rail with grid via")
            else:
                objects.append("macro rail")
        elif any(kind == "supply via" and supply_net == net and near(box, rect)
                 for kind, supply_net, shape_layer, rect in supply):
            objects.append("grid via")
        elif any(supply_net == net and near(box, rect) for _, supply_net, _, rect in supply):
            objects.append("grid strap")
        else:
            objects.append("supply net")

    # An instance named as a source is the macro's obstruction or one of its pins
    for other in violation["others"]:
        if not other.startswith("inst:"):
            objects.append(other.split(":", 1)[0])
        elif any(kind == "obstruction" and shape_layer in layers and near(box, rect)
                 for kind, _, shape_layer, rect in macro_shapes):
            objects.append("macro obstruction")
        else:
            objects.append("macro pin")

    # One net alone meets an object without a net, or its own pin
    if len(violation["nets"]) == 1 and not violation["others"]:
        if any(kind == "obstruction" and shape_layer in layers and near(box, rect)
               for kind, _, shape_layer, rect in macro_shapes):
            objects.append("macro obstruction")
        elif any(kind == "pin" and shape_layer in layers and near(box, rect)
                 for kind, _, shape_layer, rect in macro_shapes):
            objects.append("macro pin")
        else:
            objects.append("same net")
    pair = " / ".join(sorted(objects))

    # Place against the macro
    if macro is None:
        where = "away from macros"
    else:
        side = pin_edge(macro)
        x1, y1, x2, y2 = macro["box"]
        edge = {"left": abs((box[0] + box[2]) / 2 - x1), "right": abs((box[0] + box[2]) / 2 - x2),
                "bottom": abs((box[1] + box[3]) / 2 - y1), "top": abs((box[1] + box[3]) / 2 - y2)}[side]
        where = "pin edge" if edge <= 0.5 else "elsewhere at macro"
    return pair, where, macro


def describe_macros(placed, supply, signal_vias, violations, die):
    straps = [rect for kind, net, layer, rect in supply if kind == "strap" and layer == "M5"]
    for macro in placed:
        x1, y1, x2, y2 = macro["box"]
        side = pin_edge(macro)
        edge_x = {"left": x1, "right": x2}.get(side, float("nan"))
        facing = {"left": x1 - die[0], "right": die[2] - x2, "bottom": y1 - die[1], "top": die[3] - y2}[side]

        # Open room in front of the pin edge, to the die or the next macro
        for other in placed:
            if other is macro:
                continue
            ox1, oy1, ox2, oy2 = other["box"]
            if side in ("left", "right") and oy1 < y2 and y1 < oy2:
                if side == "left" and ox2 <= x1:
                    facing = min(facing, x1 - ox2)
                if side == "right" and ox1 >= x2:
                    facing = min(facing, ox1 - x2)
            if side in ("bottom", "top") and ox1 < x2 and x1 < ox2:
                if side == "bottom" and oy2 <= y1:
                    facing = min(facing, y1 - oy2)
                if side == "top" and oy1 >= y2:
                    facing = min(facing, oy1 - y2)
        nearest = min((min(abs(rect[0] - edge_x), abs(rect[2] - edge_x)) for rect in straps
                       if rect[1] < y2 and y1 < rect[3]), default=float("nan"))
        vias = sorted({round(abs((rect[0] + rect[2]) / 2 - edge_x), 3) for kind, _, layer, rect in supply
                       if kind == "supply via" and layer == "V4" and near(rect, macro["box"], 0)})
        pins = [rect for kind, _, layer, rect in macro["shapes"] if kind == "pin" and layer == "M4"]
        entered = sum(1 for x, y in signal_vias if near((x, y, x, y), macro["box"], 0.05)
                      and any(near((x, y, x, y), rect, 0.012) for rect in pins))
        print(f"  {macro['master']} {ORIENTS.get(macro['orient'], macro['orient'])} at ({x1:.3f}, {y1:.3f}), "
              f"pins {side}, origin y mod 0.048 = {round(y1 * 1000) % 48} nm, room before the pins {facing:.1f} um, "
              f"nearest M5 strap {nearest:.3f} um from the pin edge, "
              f"macro grid V4 columns at {', '.join(f'{v:.3f}' for v in vias[:3])} um, "
              f"{entered} of {len(pins)} pins entered by a via from M5, {violations.get(macro['name'], 0)} violations")


def main():
    parser = argparse.ArgumentParser(description="Class router violations by layer and the objects that meet")
    parser.add_argument("--lef", action="append", required=True, help="LEF of the RAM macros")
    parser.add_argument("--def", dest="def_file", required=True, help="routed layout")
    parser.add_argument("report", help="violation report of the router")
    args = parser.parse_args()

    print(f"drc_classes: reading {args.def_file} and {args.report}", flush=True)
    macros = read_lef_macros(args.lef)
    die, placed, supply, signal_vias = read_def(args.def_file, macros)
    violations = read_violations(args.report)
    if not supply:
        fail("no supply shapes in the layout")

    # Counts by layer, objects and place
    counts = collections.Counter()
    by_macro = collections.Counter()
    by_instance = collections.Counter()
    for violation in violations:
        pair, where, macro = classify(violation, placed, supply)
        counts[(violation["layer"], pair, where)] += 1
        if macro is not None:
            by_macro[(macro["master"], ORIENTS.get(macro["orient"], macro["orient"]))] += 1
            by_instance[macro["name"]] += 1

    # Macros and what lies at their pin edges
    print(f"macros: {len(placed)}")
    describe_macros(placed, supply, signal_vias, by_instance, die)
    print(f"violations: {len(violations)}")
    for (layer, pair, where), count in sorted(counts.items(), key=lambda item: -item[1]):
        print(f"  {count:6d}  {layer:3s}  {pair:45s}  {where}")
    print("violations by macro type and orientation:")
    for (master, orient), count in sorted(by_macro.items()):
        print(f"  {count:6d}  {master} {orient}")


if __name__ == "__main__":
    main()
