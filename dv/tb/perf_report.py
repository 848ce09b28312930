#!/usr/bin/env python3
"""Reduce the PERF lines of performance case logs to figures, one line per figure."""

import argparse
import ast
import os
import re
import sys

ROOT = os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', '..')
INTERFACE_SPEC = os.path.join(ROOT, 'doc', 'interface.rst')

CAPACITY_PRBS = 273
CAPACITY_CYCLES = 150_000
TILE_PACE = 432
CHAN_BLOCK_LIMIT = 480
N_ENGINES = 4
SHARE_TOLERANCE = 0.02

# Names the fairness bound may use besides the constants its section defines: the weight, the
# largest combined charge of a turn, its iteration part, the largest tile charge, the window total
# of all cells and the sum of the weights
BOUND_INPUTS = ('w', 'L', 'P', 'K', 'T', 'W')
TURN_TILES = 8
BOUND_NODES = (ast.Expression, ast.BinOp, ast.UnaryOp, ast.Add, ast.Sub, ast.Mult, ast.Div, ast.USub, ast.Name,
               ast.Load, ast.Constant, ast.Call)
BOUND_CALLS = {'round': round, 'abs': abs, 'max': max, 'min': min}

# Cycles per tile that every unit must hold for the capacity job to meet its target
CAPACITY_PACE = CAPACITY_CYCLES // CAPACITY_PRBS


class Report:
    def __init__(self, name):
        self.name = name
        self.lines = []
        self.missed = 0
        self.reported_only = False

    def figure(self, label, value, target, ok):
        text = value if isinstance(value, str) else str(value)
        if self.reported_only:
            self.note('%s %s (reported, no target here)' % (label, text))
            return
        self.lines.append('figure %s.%s %s target %s %s' % (self.name, label, text, target, 'PASS' if ok else 'MISS'))
        if not ok:
            self.missed += 1

    def at_most(self, label, value, limit):
        if value is None:
            self.figure(label, 'none', '<=%d' % limit, False)
        else:
            self.figure(label, value, '<=%d' % limit, value <= limit)

    def note(self, text):
        self.lines.append('    %s' % text)


def read_spec(folder):
    spec = {'cells': {}, 'hbuf': [], 'latency': [], 'backlog': {}}
    with open(os.path.join(folder, 'perf.txt')) as f:
        for line in f:
            t = line.split()
            if not t:
                continue
            if t[0] == 'tiles':
                spec['tiles'] = int(t[1])
            elif t[0] == 'cell':
                spec['cells'][int(t[1])] = int(t[2])
            elif t[0] == 'hbuf':
                spec['hbuf'].append(int(t[1]))
            elif t[0] == 'latency':
                spec['latency'].append(int(t[1]))
            elif t[0] == 'capacity':
                spec['capacity'] = (int(t[1]), int(t[2]), int(t[3]))
            elif t[0] == 'rates':
                spec['rates'] = t[1:] == ['reported']
            elif t[0] == 'latency_target':
                spec['latency_target'] = (int(t[1]), int(t[2]))
            elif t[0] == 'share':
                spec['share'] = (int(t[1]), int(t[2]), [int(w) for w in t[3].split(',')], t[4].split(','))
                spec['share_bound'] = t[5:] == ['bound']
            elif t[0] == 'backlog':
                spec['backlog'][int(t[1])] = int(t[2])
            elif t[0] == 'isolate':
                spec['isolate'] = (int(t[1]), int(t[2]))
            elif t[0] == 'same':
                spec['same'] = int(t[1])
            elif t[0] == 'mf_rate':
                spec['mf_rate'] = (int(t[1]), int(t[2]))
            else:
                raise ValueError('perf.txt line not understood: %s' % line.strip())
    return spec


# Fields of each PERF line; a shorter line was cut off by a killed run
WIDTHS = {'doorbell': 3, 'latency': 4, 'complete': 5, 'traffic': 7, 'unit': 5, 'sample': 4, 'counters': 7, 'same': 4}


def read_log(path):
    log = {'doorbell': [], 'latency': [], 'complete': [], 'traffic': None, 'unit': {}, 'sample': [],
           'counters': [], 'same': [], 'verdict': None, 'differ': False, 'read_errors': 0, 'matched': False, 'cut': 0,
           'pace_count': {}, 'pace_event': {}}
    with open(path, errors='replace') as f:
        for line in f:
            if line.startswith('PASS '):
                log['verdict'] = 'PASS'
            elif line.startswith('FAIL '):
                log['verdict'] = 'FAIL'
            if 'bytes differ' in line:
                log['differ'] = True
            if re.match(r'ERROR host\.txt line \d+: read', line):
                log['read_errors'] += 1
            if re.search(r'beats of expect\.hex match', line):
                log['matched'] = True
            if not line.startswith('PERF '):
                continue
            t = line.split()
            kind, values = t[1], t[2:]
            if kind in WIDTHS and len(values) < WIDTHS[kind]:
                log['cut'] += 1
                continue
            if kind == 'doorbell':
                log['doorbell'].append(tuple(int(v) for v in values))
            elif kind == 'latency':
                log['latency'].append(tuple(int(v) for v in values))
            elif kind == 'complete':
                log['complete'].append(tuple(int(v) for v in values))
            elif kind == 'traffic':
                log['traffic'] = tuple(int(v) for v in values)
            elif kind == 'unit':
                log['unit'][values[0]] = tuple(int(v) for v in values[1:])
            elif kind == 'sample':
                log['sample'].append(tuple(int(v) for v in values))
            elif kind == 'counters':
                log['counters'].append(tuple(int(v) for v in values))
            elif kind == 'same':
                log['same'].append((values[0], values[1], int(values[2]), int(values[3])))
            elif kind == 'pace_count' and len(values) == 2:
                log['pace_count'][values[0]] = int(values[1])
            elif kind == 'pace_event' and values:
                log['pace_event'][values[0]] = [int(v) for v in values[1:]]
    return log


def bitexact(report, log):
    ok = log['matched'] and not log['differ'] and log['read_errors'] == 0
    report.figure('bitexact', int(ok), '1', ok)


def capacity(report, spec, log):
    cell, index, target = spec['capacity']
    ages = [age for c, k, _, _, age in log['complete'] if c == cell and k == index]
    if target == 0:
        # no target: the job must complete, and its cycles are reported
        report.figure('cycles', ages[0] if ages else 'none', 'reported', bool(ages))
    else:
        report.at_most('cycles', ages[0] if ages else None, target)


def rates(report, spec, log):
    tiles = spec['tiles']
    if log['traffic'] is None:
        report.figure('read_cycles_per_tile', 'none', '<=%d' % TILE_PACE, False)
        report.figure('write_cycles_per_tile', 'none', '<=%d' % TILE_PACE, False)
    else:
        h_beats, other_beats, w_beats, ar, aw, first, last = log['traffic'][:7]
        span = max(1, last - first)
        if len(log['traffic']) == 9:
            report.note('mean transactions in flight: %.1f reads, %.1f writes'
                        % (log['traffic'][7] / span, log['traffic'][8] / span))
        report.at_most('read_cycles_per_tile', round((h_beats + other_beats) / tiles, 1), TILE_PACE)
        report.at_most('write_cycles_per_tile', round(w_beats / tiles, 1), TILE_PACE)
        report.note('read channel: %.1f H beats per tile' % (h_beats / tiles))
        report.note('read channel: %d H beats and %d other beats in %d bursts, %.1f%% of %d cycles'
                    % (h_beats, other_beats, ar, 100 * (h_beats + other_beats) / span, span))
        report.note('write channel: %d beats in %d bursts, %.1f%% of %d cycles' % (w_beats, aw, 100 * w_beats / span,
                                                                                  span))
    chan_work(report, log)
    seen = log['unit'].get('chan')
    if seen and seen[0] > 0:
        report.note('dl_chan bank commits every %.1f cycles per tile, waits included' % ((seen[2] - seen[1]) / seen[0]))
    for unit in ('mf', 'las'):
        seen = log['unit'].get(unit)
        if not seen or seen[0] <= 0:
            report.at_most('%s_cycles_per_tile' % unit, None, CAPACITY_PACE)
            continue
        tiles_after_first, first, last, count = seen
        report.at_most('%s_cycles_per_tile' % unit, round((last - first) / tiles_after_first, 1), CAPACITY_PACE)


def chan_work(report, log):
    """dl_chan's own cycles per block, from its busiest stage, and its waits apart."""
    counts = log['pace_count']
    blocks = len(log['pace_event'].get('blk', []))
    if not blocks or 'cycles' not in counts:
        report.at_most('chan_work_per_block', None, CHAN_BLOCK_LIMIT)
        return
    stages = {'front': counts.get('chan_front.state1', 0) + counts.get('chan_front.state2', 0),
              'factor': counts.get('chan_factor.work', 0),
              'post': counts.get('chan_post.busy', 0)}
    busiest = max(stages, key=stages.get)
    report.at_most('chan_work_per_block', round(stages[busiest] / blocks, 1), CHAN_BLOCK_LIMIT)
    report.note('dl_chan work per block: front %.1f, factor %.1f, post %.1f cycles over %d blocks'
                % (stages['front'] / blocks, stages['factor'] / blocks, stages['post'] / blocks, blocks))

    def per_block(*names):
        return sum(counts.get(n, 0) for n in names) / blocks

    report.note('dl_chan waits per block: front stage idle %.1f cycles, of them %.1f with a block offered and no '
                'dl_mf bank free, %.1f with a bank free and no block offered (%.1f for H or noise, %.1f for a tile)'
                % (per_block('chan_front.state0'), per_block('blk.blocked_mf_bank'),
                   per_block('blk.starved_h_store', 'blk.starved_no_tile'), per_block('blk.starved_h_store'),
                   per_block('blk.starved_no_tile')))


def mf_rate(report, spec, log):
    res, limit = spec['mf_rate']
    seen = log['unit'].get('mf')
    if not seen or seen[0] <= 0:
        report.figure('mf_cycles_per_re', 'none', '<=%d' % limit, False)
        return
    tiles_after_first, first, last, _ = seen
    report.at_most('mf_cycles_per_re', round((last - first) / tiles_after_first / res, 2), limit)


def pace(report, log):
    """Where the cycles of a tile go, from the pace probe of a one-cell case."""
    events, counts = log['pace_event'], log['pace_count']
    blocks = events.get('blk', [])
    if len(blocks) < 8 or 'cycles' not in counts:
        report.note('pace: no probe lines in the log')
        return
    low, high = len(blocks) // 4, len(blocks) - 1

    def after_start(kind):
        times = events.get(kind, [])
        if len(times) < high:
            return 'none'
        return '%+.0f' % (sum(times[k] - blocks[k] for k in range(low, high)) / (high - low))

    report.note('pace: per block from its dl_chan start (blocks %d to %d): tile admitted %s, IQ read %s, IQ landed '
                '%s, H read %s, H landed %s, bank commit %s, dl_mf start %s, dl_mf end %s, dl_las end %s'
                % (low, high - 1, after_start('tile'), after_start('irc'), after_start('iq_land'),
                   after_start('h_read'), after_start('h_land'), after_start('commit'), after_start('mf_start'),
                   after_start('mf_end'), after_start('lre')))
    gaps = sorted(blocks[k] - blocks[k - 1] for k in range(low, high))
    report.note('pace: dl_chan block starts every %.1f cycles, median gap %d, largest %d'
                % ((blocks[high - 1] - blocks[low - 1]) / (high - low), gaps[len(gaps) // 2], gaps[-1]))
    cycles = counts['cycles']

    def share(*names):
        return '%.1f%%' % (100.0 * sum(counts.get(n, 0) for n in names) / cycles)

    report.note('pace: dl_chan block command blocked by the front stage %s, by the dl_mf bank %s, waiting for H or '
                'noise %s, waiting for a tile %s'
                % (share('blk.blocked_front'), share('blk.blocked_mf_bank'),
                   share('blk.idle_h_store', 'blk.starved_h_store'), share('blk.idle_no_tile', 'blk.starved_no_tile')))
    report.note('pace: turn offers blocked by staging %s, tile offers blocked by IQ slots %s, dl_mf waiting for IQ '
                'landing %s, for a tile %s, IQ beats blocked by the dl_mf bank %s'
                % (share('turn.blocked'), share('tile.blocked_iq_slots', 'tile.blocked_iq_command'),
                   share('iq.idle_iq_landing'), share('iq.idle_no_tile'), share('iq.blocked_mf_bank')))
    turns, ends = events.get('turn', []), events.get('lre', [])
    waits = [turns[t] - ends[8 * (t - 2) + 7] for t in range(2, len(turns)) if 8 * (t - 2) + 7 < len(ends)]
    if waits:
        report.note('pace: a turn is accepted %.0f cycles after the last dl_las tile of the turn two before it'
                    % (sum(waits) / len(waits)))


def latency(report, spec, log):
    limit, wanted = spec['latency_target']
    samples = [lat for cell, _, _, lat in log['latency'] if cell in spec['latency']]
    report.at_most('max_cycles', max(samples) if samples else None, limit)
    report.figure('samples', len(samples), '%d' % wanted, len(samples) >= wanted)
    if samples:
        report.note('latency samples: %s' % ' '.join(str(s) for s in samples))


def fairness_bound(path=INTERFACE_SPEC):
    """The right-hand side of the fairness bound in the interface specification (Scheduling and
    sharing), as a function of the bound's inputs. The constants are the ``X = number`` definitions
    of the section, and sum(w) is the sum of the weights (W). Raises ValueError when the section,
    the bound or a name in it is not found."""
    with open(path) as f:
        text = f.read()
    start = text.find('\nScheduling and sharing\n')
    if start < 0:
        raise ValueError('no section Scheduling and sharing in %s' % path)
    # The section ends at the next heading of its own level or above, not at its subsections
    end = re.search(r'\n\S[^\n]*\n[-=]{4,}\n', text[start + 30:])
    section = text[start:start + 30 + end.start()] if end else text[start:]
    found = re.search(r'``\|C\s*-[^`|]*\|\s*<=\s*([^`]+)``', section)
    if not found:
        raise ValueError('no fairness bound |C - ...| <= ... in Scheduling and sharing')
    formula = found.group(1).strip()
    constants = {name: int(value) for name, value in re.findall(r'``([A-Za-z]\w*) = (\d+)``', section)
                 if name not in BOUND_INPUTS}
    tree = ast.parse(formula.replace('sum(w)', 'W'), mode='eval')
    for node in ast.walk(tree):
        if not isinstance(node, BOUND_NODES):
            raise ValueError('fairness bound %s: %s not understood' % (formula, type(node).__name__))
        if isinstance(node, ast.Call) and not (isinstance(node.func, ast.Name) and node.func.id in BOUND_CALLS):
            raise ValueError('fairness bound %s: call not understood' % formula)
        if isinstance(node, ast.Name) and node.id not in BOUND_INPUTS and node.id not in constants \
                and node.id not in BOUND_CALLS:
            raise ValueError('fairness bound %s: %s is not defined in its section' % (formula, node.id))
    code = compile(tree, 'fairness bound', 'eval')

    def bound(**inputs):
        return eval(code, {'__builtins__': {}}, dict(BOUND_CALLS, **constants, **inputs))
    return formula, bound


def windows_of(spec, log):
    """Sample rounds inside the backlogged interval, and the window length in rounds."""
    period, per_window, weights, kinds = spec['share']
    cells = len(weights)
    rounds = {}
    order = []
    for t, cell, cycles, iters in log['sample']:
        if cell == 0:
            order.append(t)
            rounds[t] = {}
        if order and cell < cells:
            rounds[order[-1]][cell] = (cycles, iters)
    first_doorbells = {}
    for cell, t, _ in log['doorbell']:
        first_doorbells.setdefault(cell, t)
    start = max(first_doorbells.values()) + 2 * period if len(first_doorbells) == cells else None
    ends = []
    for cell, count in spec['backlog'].items():
        done = [t for c, k, _, t, _ in log['complete'] if c == cell and k == count - 2]
        ends.append(done[0] if done else None)
    if start is None or None in ends:
        return [], per_window, start, None
    end = min(ends)
    valid = [t for t in order if start <= t <= end and len(rounds[t]) == cells]
    return [(rounds[valid[i]], rounds[valid[i + per_window]])
            for i in range(len(valid) - per_window)], per_window, start, end


def turn_charges(log):
    """Combined charge of one job of each cell and its iteration part, from the closing counters.
    Every job of a cell in the sharing cases is one turn on the same input."""
    final = {}
    for t, cell, cycles, iters, degraded, dlmiss, jobs in log['counters']:
        final[cell] = (cycles, iters, jobs)
    charges = {}
    for cell, (cycles, iters, jobs) in final.items():
        if jobs:
            charges[cell] = ((cycles + iters / N_ENGINES) / jobs, iters / N_ENGINES / jobs)
    return charges


def sharing(report, spec, log):
    period, per_window, weights, kinds = spec['share']
    pairs, _, start, end = windows_of(spec, log)
    report.note('backlogged from cycle %s to %s, %d sliding windows of %d cycles'
                % (start, end, len(pairs), period * per_window))
    cells = range(len(weights))
    total = sum(weights)
    worst = {}
    worst_excess = {}
    charges = turn_charges(log)

    # The fairness bound of the scheduler as the interface specification states it, in cycles of
    # combined charge, so that a correction of the text is checked without a change here
    formula, bound_of = fairness_bound()
    largest_tile = max(((turn - iters) / TURN_TILES for turn, iters in charges.values()), default=0.0)
    for a, b in pairs:
        cyc = [(b[c][0] - a[c][0]) % 2 ** 32 for c in cells]
        its = [(b[c][1] - a[c][1]) % 2 ** 32 for c in cells]
        comb = [cyc[c] + its[c] / N_ENGINES for c in cells]
        for kind, values in (('cycles', cyc), ('iters', its), ('combined', comb)):
            s = sum(values)
            for c in cells:
                share = values[c] / s if s else None
                goal = weights[c] / total
                dev = abs(share - goal) if share is not None else float('inf')
                key = (kind, c)
                if key not in worst or dev > worst[key][0]:
                    worst[key] = (dev, share)
        s = sum(comb)
        for c in cells:
            excess = abs(comb[c] - s * weights[c] / total)
            bound = (bound_of(w=weights[c], L=charges[c][0], P=charges[c][1], K=largest_tile, T=s, W=total)
                     if c in charges else 0)
            if c not in worst_excess or excess - bound > worst_excess[c][0] - worst_excess[c][2]:
                worst_excess[c] = (excess, s, bound)
    for kind in ('cycles', 'iters', 'combined'):
        for c in cells:
            goal = weights[c] / total
            target = '%.4f+-%.2f' % (goal, SHARE_TOLERANCE)
            label = 'cell%d.%s_share' % (c, {'cycles': 'cycle', 'iters': 'iteration', 'combined': 'combined'}[kind])
            checked = kind in kinds and not spec['share_bound']
            if (kind, c) not in worst:
                if checked:
                    report.figure(label, 'none', target, False)
                continue
            dev, share = worst[(kind, c)]
            value = 'undefined' if share is None else '%.4f' % share
            if checked:
                report.figure(label, value, target, dev <= SHARE_TOLERANCE)
            else:
                report.note('%s %s (worst window, not a target here)' % (label, value))
    # Checked in the short windows, reported in points in the long ones
    report.note('fairness bound %s' % formula)
    for c in cells:
        label = 'cell%d.combined_deviation' % c
        if c not in worst_excess or c not in charges:
            if spec['share_bound']:
                report.figure(label, 'none', 'bound', False)
            continue
        turn, iters = charges[c]
        excess, window_total, bound = worst_excess[c]
        if spec['share_bound']:
            report.figure(label, '%.0f' % excess, '<=%.0f' % bound, excess <= bound)
        report.note('cell%d: turn charge %.0f with %.0f of iterations, largest tile %.0f, bound %.0f cycles, %.2f '
                    'points of the worst window total %.0f' % (c, turn, iters, largest_tile, bound,
                                                               100 * bound / window_total, window_total))


def isolation(report, spec, log):
    noise_cell, deadline = spec['isolate']
    final = {}
    for t, cell, cycles, iters, degraded, dlmiss, jobs in log['counters']:
        final[cell] = dlmiss
    others = [c for c in range(8) if c != noise_cell]
    if all(c in final for c in others):
        misses = sum(final[c] for c in others)
        report.figure('deadline_misses', misses, '0', misses == 0)
    else:
        report.figure('deadline_misses', 'none', '0', False)
    ages = [age for c, _, _, _, age in log['complete'] if c in others]
    report.at_most('worst_job_cycles', max(ages) if len(ages) == len(others) else None, deadline)


def determinism(report, spec, log):
    differing = sum(d for _, _, _, d in log['same'])
    ok = len(log['same']) == spec['same'] and differing == 0
    value = differing if len(log['same']) == spec['same'] else 'none'
    report.figure('differing_bytes', value, '0', ok)


def reduce_case(folder, log_path):
    name = os.path.basename(folder.rstrip('/'))
    report = Report(name)
    spec = read_spec(folder)
    if not os.path.isfile(log_path):
        report.figure('log', 'none', 'present', False)
        return report, False
    log = read_log(log_path)
    if log['verdict'] is None:
        report.note('the log has no verdict line, so the run did not finish')
    bitexact(report, log)
    if 'capacity' in spec:
        capacity(report, spec, log)
    if 'rates' in spec:
        report.reported_only = spec['rates']
        rates(report, spec, log)
        pace(report, log)
        report.reported_only = False
    if 'latency_target' in spec:
        latency(report, spec, log)
    if 'share' in spec:
        sharing(report, spec, log)
    if 'isolate' in spec:
        isolation(report, spec, log)
    if 'same' in spec:
        determinism(report, spec, log)
    if 'mf_rate' in spec:
        mf_rate(report, spec, log)
    return report, log['verdict'] == 'PASS'


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument('--logs', required=True, help='folder of the run_<case>.log files')
    parser.add_argument('cases', nargs='+', help='case folders')
    args = parser.parse_args()
    passed = failed = 0
    for folder in args.cases:
        name = os.path.basename(folder.rstrip('/'))
        log_path = os.path.join(args.logs, 'run_%s.log' % name)
        try:
            report, clean = reduce_case(folder, log_path)
        except (OSError, ValueError, IndexError, KeyError) as err:
            print('FAIL perf/%s (report not made: %s)' % (name, err))
            failed += 1
            continue
        for line in report.lines:
            print(line)
        if clean and report.missed == 0:
            print('PASS perf/%s' % name)
            passed += 1
        else:
            why = []
            if not clean:
                why.append('testbench errors, see %s' % log_path)
            if report.missed:
                why.append('%d figures missed' % report.missed)
            print('FAIL perf/%s (%s)' % (name, ', '.join(why)))
            failed += 1
    print('%d passed, %d failed' % (passed, failed))
    return 1 if failed else 0


if __name__ == '__main__':
    sys.exit(main())
