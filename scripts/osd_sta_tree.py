#!/usr/bin/env python3
# =============================================================================
# osd_sta_tree.py : bottom-up timing of a hierarchical netlist
# =============================================================================

import argparse
import os
import re
import subprocess
import sys
import time

STA_TCL = os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', 'syn', 'osd_sta.tcl')

MODULE_RE = re.compile(r'^module (\\\S+ |[A-Za-z_][\w$]*)\s*\(')
INSTANCE_RE = re.compile(r'^\s+(\\\S+ |[A-Za-z_][\w$]*)\s+(\\\S+ |[A-Za-z_][\w$]*)\s*\(')
SUMMARY_KEYS = ('design', 'wns', 'tns', 'hold_wns', 'setup_path', 'hold_path')


class TimingError(Exception):
    pass


# -----------------------------------------------------------------------------
# Netlist split
# -----------------------------------------------------------------------------
def bare(name):
    return name[1:].rstrip() if name.startswith('\\') else name


def cell_name(name):
    """Liberty-safe name of a module."""
    return re.sub(r'\W', '_', bare(name))


def split_netlist(netlist, folder):
    """Write each module to its own file and return its submodules."""
    modules = {}
    order = []
    current = None
    lines = []
    with open(netlist) as file:
        for line in file:
            if current is None:
                match = MODULE_RE.match(line)
                if match:
                    current = bare(match.group(1))
                    lines = [line]
                    modules[current] = set()
                    order.append(current)
                continue
            lines.append(line)
            match = INSTANCE_RE.match(line)
            if match:
                modules[current].add(bare(match.group(1)))
            if line.startswith('endmodule'):
                write_module(folder, current, lines)
                current = None
    if current is not None:
        raise TimingError(f'{netlist}: module {current} has no endmodule')
    names = {name: cell_name(name) for name in modules}
    if len(set(names.values())) != len(names):
        raise TimingError(f'{netlist}: two modules map to one cell name')
    for name in modules:
        modules[name] &= set(modules)
    rename_modules(folder, modules, names)
    return modules, names


def write_module(folder, name, lines):
    path = os.path.join(folder, cell_name(name) + '.v')
    os.makedirs(folder, exist_ok=True)
    with open(path, 'w') as file:
        file.writelines(lines)


def rename_modules(folder, modules, names):
    """Give every module and submodule reference its cell name."""
    escaped = {'\\' + name + ' ': names[name] + ' ' for name in modules if names[name] != name}
    for name in modules:
        path = os.path.join(folder, names[name] + '.v')
        with open(path) as file:
            text = file.read()
        if escaped:
            for old in [name] + sorted(modules[name]):
                key = '\\' + old + ' '
                if key in escaped:
                    text = text.replace(key, escaped[key])
        with open(path, 'w') as file:
            file.write(text)


def leaf_first(modules, top):
    done = []
    seen = set()

    def visit(name):
        if name in seen:
            return
        seen.add(name)
        for child in sorted(modules[name]):
            visit(child)
        done.append(name)

    visit(top)
    return done


# -----------------------------------------------------------------------------
# One OpenSTA run
# -----------------------------------------------------------------------------
class Runner:
    def __init__(self, deadline, slews):
        self.deadline = deadline
        self.slews = slews

    def run(self, folder, top, netlist, level, models, model=None):
        os.makedirs(folder, exist_ok=True)
        env = dict(os.environ)
        env.update({
            'OSD_TOP': top,
            'OSD_OUT': folder,
            'OSD_NETLIST': netlist,
            'OSD_LEVEL': level,
            'OSD_MODEL': model or '',
            'OSD_MODEL_SLEWS': ' '.join(f'{s:g}' for s in self.slews),
            'OSD_MODELS_MAX': ' '.join(m + '.lib' for m in models),
            'OSD_MODELS_MIN': ' '.join(m + '_min.lib' for m in models),
            'OSD_ALIASES': ' '.join(m + '.alias' for m in models),
        })
        if os.path.exists(os.path.join(folder, 'summary.txt')):
            os.remove(os.path.join(folder, 'summary.txt'))
        remaining = self.deadline - time.time()
        if remaining <= 0:
            raise TimingError(f'{top}: time limit reached before timing')
        log = os.path.join(folder, 'sta.log')
        with open(log, 'w') as file:
            try:
                result = subprocess.run(['sta', '-no_init', '-exit', STA_TCL], env=env,
                                        stdout=file, stderr=subprocess.STDOUT,
                                        timeout=remaining)
            except subprocess.TimeoutExpired:
                raise TimingError(f'{top}: time limit reached in OpenSTA')
        if result.returncode != 0:
            raise TimingError(f'{top}: OpenSTA exit {result.returncode}: {last_line(log)}')
        with open(log) as file:
            for line in file:
                if line.startswith('Error') or 'Creating black box' in line \
                        or 'not found' in line:
                    raise TimingError(f'{top}: {line.strip()}')
        summary = read_summary(os.path.join(folder, 'summary.txt'))
        if model:
            make_models(model, self.slews)
        return summary


def last_line(path):
    with open(path) as file:
        lines = [line.strip() for line in file if line.strip()]
    return lines[-1] if lines else 'no output'


def read_pairs(path, keys):
    if not os.path.exists(path):
        raise TimingError(f'{path} missing')
    values = {}
    with open(path) as file:
        for line in file:
            fields = line.split(None, 1)
            if len(fields) != 2:
                raise TimingError(f'{path}: unparsed line "{line.strip()}"')
            values[fields[0]] = fields[1].strip()
    missing = [key for key in keys if key not in values]
    if missing:
        raise TimingError(f'{path}: no {" ".join(missing)}')
    return values


def read_summary(path):
    values = read_pairs(path, SUMMARY_KEYS)
    summary = {'design': values['design']}
    for key in ('wns', 'hold_wns'):
        summary[key] = number(values[key], path)
    for key in ('setup_path', 'hold_path'):
        fields = values[key].split()
        if len(fields) != 3:
            raise TimingError(f'{path}: unparsed {key} "{values[key]}"')
        summary[key] = (None if fields[0] == 'none' else number(fields[0], path), fields[1], fields[2])
    return summary


def number(text, path):
    try:
        return float(text)
    except ValueError:
        raise TimingError(f'{path}: "{text}" is not a number')


# -----------------------------------------------------------------------------
# Setup and hold models
# -----------------------------------------------------------------------------
GROUP_RE = re.compile(r'pin\("([^"]*)"\)|timing\(\) \{(.*?)\n      \}', re.S)
TABLE_RE = re.compile(r'(\w+)\((\w+)\) \{\s*(?:index_1\("([^"]*)"\);\s*)?values\("([^"]*)"\);\s*\}')
TEMPLATE_RE = re.compile(r'  lu_table_template\((\w+)\) \{\s*variable_1 : (\w+);\s*index_1\("([^"]*)"\);\s*\}\n')
CHECK_TYPES = ('setup_rising', 'setup_falling', 'hold_rising', 'hold_falling')
EDGE_TYPES = ('rising_edge', 'falling_edge')


def timing_groups(text):
    """Yield the span, pin, arc type and related pin of every timing group."""
    pin = None
    for match in GROUP_RE.finditer(text):
        if match.group(1) is not None:
            pin = match.group(1)
            continue
        body = match.group(2)
        related = re.search(r'related_pin : "([^"]*)";', body)
        kind = re.search(r'timing_type : (\w+);', body)
        yield (match.start(2), match.end(2), pin, kind.group(1) if kind else None,
               related.group(1) if related else None)


def read_arcs(path, loads):
    arcs = {}
    with open(path) as file:
        for line in file:
            fields = line.rstrip('\n').split('\t')
            if fields[0] == 'load' and len(fields) == 4:
                loads[fields[1]] = (float(fields[2]), float(fields[3]))
            elif fields[0] == 'arc' and len(fields) == 7:
                source, source_edge, port, edge = fields[1:5]
                arcs.setdefault((source, port), {})[(source_edge, edge)] = \
                    {'min': float(fields[5]), 'max': float(fields[6])}
            else:
                raise TimingError(f'{path}: unparsed line "{line.strip()}"')
    return arcs


SENSES = (('positive_unate', {'rise': 'rise', 'fall': 'fall'}),
          ('negative_unate', {'rise': 'fall', 'fall': 'rise'}))


def shift_delays(text, arcs, delay, path):
    """Give every output arc the delay of each pair of edges."""
    out = []
    position = 0
    for start, end, pin, kind, related in timing_groups(text):
        if kind in EDGE_TYPES:
            source = 'clock'
        elif kind == 'combinational':
            source = related
        else:
            continue
        pairs = arcs.get((source, pin))
        if not pairs:
            raise TimingError(f'{path}: no delays measured from {source} to {pin}')
        longest = {}
        for (source_edge, edge), value in pairs.items():
            longest[edge] = max(longest.get(edge, value['max']), value['max'])
        body = text[start:end]

        def group(edges):
            def shifted(table):
                name = table.group(1)
                edge = 'rise' if 'rise' in name else 'fall'
                if (edges[edge], edge) not in pairs:
                    return ''
                if not name.startswith('cell_'):
                    return table.group(0)
                shift = pairs[(edges[edge], edge)][delay] - longest[edge]
                values = [float(v) + shift for v in table.group(4).split(',')]
                return table.group(0).replace(table.group(4), ','.join(f'{v:.5f}' for v in values))
            return TABLE_RE.sub(shifted, body)

        if source == 'clock':
            bodies = [group({'rise': 'rise', 'fall': 'rise'})]
        else:
            bodies = []
            for sense, edges in SENSES:
                if any((edges[edge], edge) in pairs for edge in ('rise', 'fall')):
                    body_sense = re.sub(r'\n\s*timing_sense : \w+;', '', group(edges))
                    bodies.append(re.sub(r'(\n(\s*)related_pin : "[^"]*";)',
                                         f'\\1\\n\\2timing_sense : {sense};', body_sense, count=1))
        out.append(text[position:start])
        out.append('\n      }\n      timing() {'.join(bodies))
        position = end
    out.append(text[position:])
    return ''.join(out)


def merge_slews(texts, slews, path):
    """Join models written at several input slews into one table each."""
    if len(texts) == 1:
        return texts[0]
    axis = ', '.join(f'{s:g}' for s in slews)
    base = texts[0]
    groups = [list(timing_groups(text)) for text in texts]
    if len({len(g) for g in groups}) != 1:
        raise TimingError(f'{path}: models at different slews do not match')
    out = []
    position = 0
    for index, (start, end, pin, kind, related) in enumerate(groups[0]):
        if kind not in CHECK_TYPES and kind != 'combinational':
            continue
        tables = [list(TABLE_RE.finditer(text[g[index][0]:g[index][1]]))
                  for text, g in zip(texts, groups)]
        if len({len(t) for t in tables}) != 1:
            raise TimingError(f'{path}: arc {related} to {pin} differs between slews')
        body = base[start:end]
        merged = []
        last = 0
        for number, table in enumerate(tables[0]):
            rows = [t[number].group(4) for t in tables]
            name, template, loads = table.group(1), table.group(2), table.group(3)
            indent = ' ' * 10
            if kind in CHECK_TYPES:
                lines = [f'{name}(osd_check) {{', f'index_1("{axis}");',
                         'values("' + ', '.join(rows) + '");']
            elif loads is None:
                lines = [f'{name}(osd_transition) {{', f'index_1("{axis}");',
                         'values("' + ', '.join(rows) + '");']
            else:
                rows = ', '.join(f'"{row}"' for row in rows)
                lines = [f'{name}({template}_slew) {{', f'index_1("{axis}");',
                         f'index_2("{loads}");', f'values({rows});']
            merged.append(body[last:table.start()])
            merged.append(f'\n{indent}'.join(lines) + '\n        }')
            last = table.end()
        merged.append(body[last:])
        out.append(base[position:start])
        out.append(''.join(merged))
        position = end
    out.append(base[position:])
    text = ''.join(out)

    templates = []
    for match in TEMPLATE_RE.finditer(text):
        name, variable, loads = match.groups()
        templates.append(f'  lu_table_template({name}_slew) {{\n'
                         f'    variable_1 : input_net_transition;\n'
                         f'    variable_2 : {variable};\n'
                         f'    index_1("{axis}");\n    index_2("{loads}");\n  }}\n')
    for name, variable in (('osd_check', 'constrained_pin_transition'),
                           ('osd_transition', 'input_net_transition')):
        templates.append(f'  lu_table_template({name}) {{\n    variable_1 : {variable};\n'
                         f'    index_1("{axis}");\n  }}\n')
    anchor = text.index('\n  type (') if '\n  type (' in text else text.index('\n  cell (')
    return text[:anchor + 1] + ''.join(templates) + text[anchor + 1:]


PORT_RE = re.compile(r'pin\("([^"]*)"\) \{\n(\s*)direction : \w+;\n\s*capacitance : [-\d.]+;')


def set_loads(text, loads):
    """Give every port the range of its load, the smallest for hold."""
    def ranged(match):
        pin, indent = match.groups()
        if pin not in loads:
            return match.group(0)
        low, high = loads[pin]
        return (match.group(0) + f'\n{indent}rise_capacitance_range ({low:.5f}, {high:.5f});'
                f'\n{indent}fall_capacitance_range ({low:.5f}, {high:.5f});')

    return PORT_RE.sub(ranged, text)


def make_models(model, slews):
    """Write the setup model and the hold model from the runs at each slew."""
    longest = []
    shortest = []
    clock_arcs = None
    loads = {}
    for index in range(len(slews)):
        name = f'{model}_{index}'
        with open(name + '.lib') as file:
            text = file.read()
        arcs = read_arcs(name + '.shift', loads)
        if clock_arcs is None:
            clock_arcs = {key: value for key, value in arcs.items() if key[0] == 'clock'}
        arcs.update(clock_arcs)
        longest.append(shift_delays(text, arcs, 'max', name + '.lib'))
        shortest.append(shift_delays(text, arcs, 'min', name + '.lib'))
    library = os.path.basename(model)
    with open(model + '.lib', 'w') as file:
        file.write(set_loads(merge_slews(longest, slews, model), loads))
    text = set_loads(merge_slews(shortest, slews, model), loads)
    text = text.replace(f'library ({library})', f'library ({library}_min)', 1)
    with open(model + '_min.lib', 'w') as file:
        file.write(text)


# -----------------------------------------------------------------------------
# Bottom-up timing
# -----------------------------------------------------------------------------
def time_tree(args):
    runner = Runner(time.time() + args.timeout, args.slews)
    work = os.path.join(args.out, 'sta')
    modules, names = split_netlist(args.netlist, os.path.join(work, 'netlist'))
    if args.top not in modules:
        raise TimingError(f'{args.netlist}: no module {args.top}')
    models = {}
    results = []
    for name in leaf_first(modules, args.top):
        cell = names[name]
        folder = os.path.join(work, cell)
        is_top = name == args.top
        level = 'unit' if is_top else 'module'
        model = os.path.join(args.out if is_top else folder, cell)
        child_models = [models[child] for child in sorted(modules[name])] + args.models
        netlist = os.path.join(work, 'netlist', cell + '.v')
        summary = runner.run(folder, cell, netlist, level, child_models, model)
        summary['folder'] = folder
        summary['module'] = name
        results.append(summary)
        models[name] = model
    return results


def worst(results, key):
    timed = [r for r in results if r[key][0] is not None]
    if not timed:
        return None
    return min(timed, key=lambda r: r[key][0])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--netlist', required=True)
    parser.add_argument('--top', required=True)
    parser.add_argument('--out', required=True)
    parser.add_argument('--models', nargs='*', default=[])
    parser.add_argument('--timeout', type=float, default=7200)
    parser.add_argument('--slews', type=float, nargs='+', default=[10, 40, 100, 200, 400])
    args = parser.parse_args()

    start = time.time()
    try:
        results = time_tree(args)
    except TimingError as error:
        print(f'{args.top} not timed after {time.time() - start:.0f} s: {error}')
        return 1
    lines = []
    failed = False
    for key, label in (('setup_path', 'setup'), ('hold_path', 'hold')):
        result = worst(results, key)
        if result is None:
            lines.append(f'{label} none')
            continue
        slack, begin, end = result[key]
        failed |= slack < 0
        lines.append(f'{label} {slack:.0f} {begin} -> {end} in {result["design"]}')
    with open(os.path.join(args.out, 'summary.txt'), 'w') as file:
        for result in results:
            file.write(f'level {result["design"]} wns {result["wns"]:.0f} '
                       f'hold_wns {result["hold_wns"]:.0f}\n')
        file.write('\n'.join(lines) + '\n')
    print(f'{args.top} ' + ', '.join(lines) + f', {len(results)} levels, {time.time() - start:.0f} s')
    return 2 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
