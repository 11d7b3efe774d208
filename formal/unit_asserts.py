#!/usr/bin/env python3
"""Rewrite the RTL's concurrent assertions as clocked immediate assertions.

Yosys reads only immediate assertions, so each `assert property` of the RTL is
turned into an always block with the same clock, reset condition and check.
"""
import re
import sys
from pathlib import Path

START = re.compile(r'(?:(\w+)\s*:\s*)?assert\s+property\s*\(')


def matching(text, open_at):
    depth = 0
    for pos in range(open_at, len(text)):
        if text[pos] == '(':
            depth += 1
        elif text[pos] == ')':
            depth -= 1
            if depth == 0:
                return pos
    raise ValueError('unbalanced parentheses')


def replace_call(expr, name, make):
    while True:
        at = expr.find(name + '(')
        if at < 0:
            return expr
        close = matching(expr, at + len(name))
        inner = expr[at + len(name) + 1:close]
        expr = expr[:at] + make(inner) + expr[close + 1:]


def top_level_split(expr, op):
    depth = 0
    for pos in range(len(expr)):
        if expr[pos] == '(':
            depth += 1
        elif expr[pos] == ')':
            depth -= 1
        elif depth == 0 and expr.startswith(op, pos):
            return expr[:pos], expr[pos + len(op):]
    return None


def convert(body, label):
    body = ' '.join(body.split())
    clock = re.match(r'@\s*\(\s*posedge\s+(\w+)\s*\)\s*', body)
    if not clock:
        raise ValueError('no clock: ' + body)
    clk = clock.group(1)
    body = body[clock.end():]
    enable = '1\'b1'
    dis = re.match(r'disable\s+iff\s*\(', body)
    if dis:
        close = matching(body, dis.end() - 1)
        enable = '!(' + body[dis.end():close] + ')'
        body = body[close + 1:].strip()
    body = body.replace('!$isunknown', '1\'b1 || $isunknown')
    body = replace_call(body, '$isunknown', lambda inner: '1\'b0')
    body = replace_call(body, '$stable', lambda inner: '((' + inner + ') == $past(' + inner + '))')
    body = replace_call(body, '$changed', lambda inner: '((' + inner + ') != $past(' + inner + '))')
    body = replace_call(body, '$rose', lambda inner: '((' + inner + ') && !$past(' + inner + '))')
    body = replace_call(body, '$fell', lambda inner: '(!(' + inner + ') && $past(' + inner + '))')
    body = replace_call(body, '$onehot0', lambda inner: '(((' + inner + ') & ((' + inner + ') - 1)) == 0)')
    body = replace_call(body, '$onehot', lambda inner: '((' + inner + ') != 0 && (((' + inner + ') & ((' + inner + ') - 1)) == 0))')
    name = (label + ': ') if label else ''
    delay = 0
    split = top_level_split(body, '|=>')
    if split:
        delay = 1
    else:
        split = top_level_split(body, '|->')
    if not split:
        return f'always @(posedge {clk}) if ({enable}) {name}assert ({body.strip()});'
    cause, effect = split[0].strip(), split[1].strip()
    cycles = re.match(r'##\s*(\d+)\s*', effect)
    if cycles:
        delay += int(cycles.group(1))
        effect = effect[cycles.end():]
    if delay == 0:
        return f'always @(posedge {clk}) if ({enable}) if ({cause}) {name}assert ({effect});'
    held = ' && '.join([f'({enable})'] + [f'$past({enable}, {n})' for n in range(1, delay + 1)])
    return (f'always @(posedge {clk}) if ({held}) '
            f'if ($past({cause}, {delay})) {name}assert ({effect});')


def rewrite(text, report, source):
    out = []
    pos = 0
    for found in START.finditer(text):
        if found.start() < pos:
            continue
        close = matching(text, found.end() - 1)
        end = text.index(';', close)
        tail = text[close + 1:end].strip()
        label = found.group(1)
        line = text.count('\n', 0, found.start()) + 1
        if tail:
            raise ValueError(f'{source}:{line}: action block not handled')
        out.append(text[pos:found.start()])
        out.append(convert(text[found.end():close], label))
        report.append(f'{source}:{line}: {label or "(unnamed)"}')
        pos = end + 1
    out.append(text[pos:])
    return ''.join(out)


def main():
    filelist, outdir = Path(sys.argv[1]), Path(sys.argv[2])
    outdir.mkdir(parents=True, exist_ok=True)
    report = []
    for entry in filelist.read_text().split():
        source = Path(entry)
        text = rewrite(source.read_text(), report, entry)
        (outdir / source.name).write_text(text)
    (outdir / 'asserts.txt').write_text('\n'.join(report) + '\n')
    print(f'unit assertions rewritten: {len(report)}')


if __name__ == '__main__':
    main()
