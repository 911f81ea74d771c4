#!/usr/bin/env python3
"""Check the C register header and the register tables of the interface specification against
the register package."""

import os
import re
import shutil
import subprocess
import sys
import tempfile

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), '..', '..', '..'))
PKG = os.path.join(ROOT, 'rtl', 'pkg', 'lmk_reg_pkg.sv')
BASE_PKG = os.path.join(ROOT, 'rtl', 'pkg', 'lmk_pkg.sv')
CTX_PKG = os.path.join(ROOT, 'rtl', 'pkg', 'lmk_ctx_pkg.sv')
HEADER = os.path.join(ROOT, 'sw', 'include', 'lmk_regs.h')
DOC = os.path.join(ROOT, 'doc', 'interface', 'registers.rst')

# Register tables given as offsets inside a repeated block, with the package prefix of their names
OFFSET_PREFIX = {'Digital front ends': 'DFE_', 'Loop profiles': ''}

TYPE_WIDTH = {'int unsigned': 32, 'reg_addr_t': 16, 'reg_data_t': 32, 'logic [1:0]': 2}

# Context words whose half-word fields are listed in the package, with their structs
CTX_WORDS = {'PARAM': 'ctx_param_t', 'CTRL': 'ctx_ctrl_t', 'RATE_B': 'ctx_rate_b_t'}


class Checker:
    def __init__(self):
        self.passed = 0
        self.failed = 0

    def check(self, ok, message):
        if ok:
            self.passed += 1
        else:
            self.failed += 1
            print('FAIL: ' + message)


def parse_number(text):
    text = text.strip()
    m = re.fullmatch(r"(\d+)'([hbd])([0-9A-Fa-f_]+)", text)
    if m:
        base = {'h': 16, 'b': 2, 'd': 10}[m.group(2)]
        return int(m.group(3).replace('_', ''), base), int(m.group(1))
    if re.fullmatch(r'\d+', text):
        return int(text), None
    raise ValueError(text)


def parse_package(chk):
    """Return an ordered dict of localparam name -> (value, type width)."""
    params = {}
    skip = [
        r'',
        r'//.*',
        r'package lmk_reg_pkg;',
        r'endpackage',
        r'typedef logic \[REG_(ADDR|DATA)_W-1:0\] reg_(addr|data)_t;',
    ]
    decl = re.compile(r'localparam (int unsigned|reg_addr_t|reg_data_t|logic \[1:0\]) '
                      r'([A-Z][A-Z0-9_]*) = ([^;]+);(\s*//.*)?')
    with open(PKG) as f:
        for number, line in enumerate(f, 1):
            text = line.strip()
            if any(re.fullmatch(p, text) for p in skip):
                continue
            m = decl.fullmatch(text)
            if not m:
                chk.check(False, 'package line %d not parsed: %s' % (number, text))
                continue
            kind, name, value = m.group(1), m.group(2), m.group(3)
            try:
                val, size = parse_number(value)
            except ValueError:
                chk.check(False, 'package line %d: value not parsed: %s' % (number, value))
                continue
            width = TYPE_WIDTH[kind]
            chk.check(size is None or size == width,
                      '%s: literal width %s does not match its type' % (name, size))
            chk.check(val < (1 << width), '%s: value does not fit its type' % name)
            chk.check(name not in params, '%s declared twice' % name)
            params[name] = (val, width)
    return params


def expected_header(chk, params):
    """Map every package constant to the header macro and value it must have."""
    expected = {}
    for name, (val, _) in params.items():
        macro = 'LMK_' + (name[len('ADDR_'):] if name.startswith('ADDR_') else name)
        if name.endswith('_W') and name[:-2] + '_LSB' in params:
            lsb = params[name[:-2] + '_LSB'][0]
            macro = macro[:-2] + '_MASK'
            val = ((1 << val) - 1) << lsb
        chk.check(macro not in expected, '%s maps to a macro already taken' % name)
        expected[macro] = val
    return expected


def parse_header(chk):
    """Return macro values and the array helper macros of the header."""
    values = {}
    arrays = {}
    guard = [r'#ifndef LMK_REGS_H', r'#define LMK_REGS_H', r'#endif', r'', r'/\*[^*]*\*/']
    value_re = re.compile(r'#define (LMK_[A-Z0-9_]+) (0x[0-9A-F]+u|\d+u)')
    array_re = re.compile(r'#define (LMK_[A-Z0-9_]+)\(i\) '
                          r'\((LMK_[A-Z0-9_]+)_BASE \+ \(i\) \* (LMK_[A-Z0-9_]+)_STRIDE\)')
    with open(HEADER) as f:
        for number, line in enumerate(f, 1):
            text = line.rstrip('\n')
            if any(re.fullmatch(p, text) for p in guard):
                continue
            m = value_re.fullmatch(text)
            if m:
                name = m.group(1)
                chk.check(name not in values, 'header defines %s twice' % name)
                values[name] = int(m.group(2).rstrip('u'), 0)
                continue
            m = array_re.fullmatch(text)
            if m:
                name = m.group(1)
                chk.check(m.group(2) == name and m.group(3) == name,
                          'header line %d: helper %s uses another array' % (number, name))
                arrays[name] = number
                continue
            chk.check(False, 'header line %d not parsed: %s' % (number, text))
    return values, arrays


def check_fields(chk, params):
    """Field ranges, overlaps and reset values inside each register."""
    registers = sorted((n[len('ADDR_'):] for n in params if n.startswith('ADDR_')),
                       key=len, reverse=True)
    groups = {}
    for name, (val, _) in params.items():
        if name.startswith('ADDR_'):
            chk.check(val % 4 == 0, '%s is not word aligned' % name)
        if not name.endswith('_LSB'):
            continue
        field = name[:-4]
        chk.check(field + '_W' in params, '%s has no width' % field)
        if field + '_W' not in params:
            continue
        width = params[field + '_W'][0]
        chk.check(width >= 1 and val + width <= 32, '%s does not fit 32 bits' % field)
        owner = next((r for r in registers if field.startswith(r + '_')), None)
        if owner is not None:
            groups.setdefault(owner, []).append((field, val, width))
    for owner, fields in groups.items():
        used = 0
        for field, lsb, width in fields:
            mask = ((1 << width) - 1) << lsb
            chk.check(used & mask == 0, '%s overlaps another field of %s' % (field, owner))
            used |= mask
        for suffix in ('_RESET', '_VALUE'):
            if owner + suffix in params:
                value = params[owner + suffix][0]
                chk.check(value & ~used == 0,
                          '%s%s sets bits outside the fields' % (owner, suffix))


def resolve_widths():
    """Named sizes of the shared package, for the context structs."""
    sizes = {}
    with open(BASE_PKG) as f:
        for line in f:
            m = re.match(r'\s*localparam int unsigned (\w+) = (\d+);', line)
            if m:
                sizes[m.group(1)] = int(m.group(2))
    with open(CTX_PKG) as f:
        for line in f:
            m = re.match(r'\s*localparam int unsigned (\w+) = (\d+);', line)
            if m:
                sizes[m.group(1)] = int(m.group(2))
    return sizes


def struct_fields(chk, struct, sizes):
    """Fields of a packed struct of the context package, low bit first."""
    with open(CTX_PKG) as f:
        text = f.read()
    m = re.search(r'typedef struct packed \{([^{}]*)\} %s;' % struct, text)
    chk.check(m is not None, 'struct %s not found in the context package' % struct)
    if m is None:
        return []
    fields = []
    for line in m.group(1).splitlines():
        line = line.split('//')[0].strip()
        if not line:
            continue
        fm = re.fullmatch(r'(logic(?: signed)?|band_e)\s*(?:\[(\w+)(-1)?:0\])?\s*(\w+);', line)
        chk.check(fm is not None, 'struct %s line not parsed: %s' % (struct, line))
        if fm is None:
            return []
        if fm.group(2) is None:
            width = 1
        elif fm.group(3):
            width = sizes[fm.group(2)]
        else:
            width = int(fm.group(2)) + 1
        fields.append((fm.group(4), width))
    out = []
    lsb = 0
    for name, width in reversed(fields):
        out.append((name, lsb, width))
        lsb += width
    chk.check(lsb == 64, 'struct %s is %d bits, not 64' % (struct, lsb))
    return out


def check_context_fields(chk, params):
    """Half-word fields of the slot windows against the context structs."""
    sizes = resolve_widths()
    for word, struct in CTX_WORDS.items():
        listed = {n for n in params if n.startswith('SLOT_CTX_%s_' % word) and n.endswith('_LSB')}
        for field, lsb, width in struct_fields(chk, struct, sizes):
            if field == 'reserved':
                continue
            parts = []
            if lsb < 32:
                parts.append(('LO', lsb, min(width, 32 - lsb)))
            if lsb + width > 32:
                low = max(lsb, 32)
                parts.append(('HI', low - 32, lsb + width - low))
            for half, pos, span in parts:
                if span == 32:
                    continue
                name = 'SLOT_CTX_%s_%s_%s' % (word, half, field.upper())
                listed.discard(name + '_LSB')
                got = (params.get(name + '_LSB', (None,))[0], params.get(name + '_W', (None,))[0])
                chk.check(got == (pos, span),
                          '%s is %s in the package, %s in %s' % (name, got, (pos, span), struct))
        chk.check(not listed, 'package fields with no struct field: %s' % sorted(listed))
    mode = struct_fields(chk, 'ctx_mode_t', sizes)
    for field, lsb, width in mode:
        if field in ('reserved', 'target'):
            continue
        name = 'MODE_FIELDS_' + field.upper()
        got = (params.get(name + '_LSB', (None,))[0], params.get(name + '_W', (None,))[0])
        chk.check(got == (lsb, width), '%s is %s in the package, %s in ctx_mode_t'
                  % (name, got, (lsb, width)))


def check_compiled(chk, values, arrays, params):
    """Compile the header and read every macro back through the C compiler."""
    compiler = shutil.which('gcc')
    chk.check(compiler is not None, 'gcc not found')
    if compiler is None:
        return
    lines = ['#include <stdio.h>', '#include "lmk_regs.h"', 'int main(void)', '{']
    for name in values:
        lines.append('  printf("%%s %%lu\\n", "%s", (unsigned long)(%s));' % (name, name))
    for name in arrays:
        count = params.get(name[len('LMK_'):] + '_COUNT', (0,))[0]
        for index in range(count):
            lines.append('  printf("%%s(%d) %%lu\\n", "%s", (unsigned long)%s(%du));'
                         % (index, name, name, index))
    lines += ['  return 0;', '}']
    with tempfile.TemporaryDirectory() as work:
        source = os.path.join(work, 'regs.c')
        binary = os.path.join(work, 'regs')
        with open(source, 'w') as f:
            f.write('\n'.join(lines) + '\n')
        build = subprocess.run([compiler, '-std=c99', '-Wall', '-Wextra', '-pedantic', '-Werror',
                                '-I', os.path.dirname(HEADER), source, '-o', binary],
                               capture_output=True, text=True)
        chk.check(build.returncode == 0, 'header does not compile:\n' + build.stderr)
        if build.returncode != 0:
            return
        run = subprocess.run([binary], capture_output=True, text=True)
        chk.check(run.returncode == 0, 'compiled reader failed')
        seen = dict(line.rsplit(' ', 1) for line in run.stdout.splitlines())
    for name, value in values.items():
        chk.check(int(seen.get(name, -1)) == value, '%s reads %s in C' % (name, seen.get(name)))
    for name in arrays:
        short = name[len('LMK_'):]
        base = params.get(short + '_BASE', (0,))[0]
        stride = params.get(short + '_STRIDE', (0,))[0]
        count = params.get(short + '_COUNT', (0,))[0]
        chk.check(count > 0, '%s has no count in the package' % short)
        for index in range(count):
            key = '%s(%d)' % (name, index)
            chk.check(int(seen.get(key, -1)) == base + index * stride,
                      '%s reads %s in C, package gives %d' % (key, seen.get(key),
                                                                base + index * stride))


def parse_value(text):
    text = text.replace(',', '').strip()
    return int(text, 16) if text.lower().startswith('0x') else int(text)


def doc_tables():
    """Rows of the register tables, grouped by register, with their section heading."""
    with open(DOC) as f:
        lines = f.read().splitlines()
    section = None
    tables = []
    index = 0
    while index < len(lines):
        line = lines[index]
        if index + 1 < len(lines) and re.fullmatch(r'~+', lines[index + 1]) and line.strip():
            section = line.strip()
        if line.strip() == '.. list-table::':
            rows = []
            index += 1
            while index < len(lines) and (not lines[index].strip() or lines[index].startswith(' ')):
                text = lines[index]
                if text.startswith('   * -'):
                    rows.append([text[len('   * -'):].strip()])
                elif text.startswith('     -') and rows:
                    rows[-1].append(text[len('     -'):].strip())
                index += 1
            tables.append((section, rows))
            continue
        index += 1
    return tables


def check_document(chk, params):
    """Addresses, field positions and reset values of the register tables."""
    unmatched = []
    registers = 0
    for section, rows in doc_tables():
        if not rows or rows[0][:6] not in (['Address', 'Name', 'Type', 'Bits', 'Field', 'Reset'],
                                            ['Offset', 'Name', 'Type', 'Bits', 'Field', 'Reset']):
            continue
        prefix = OFFSET_PREFIX.get(section, '') if rows[0][0] == 'Offset' else ''
        chk.check(rows[0][0] == 'Address' or section in OFFSET_PREFIX,
                  'offset table in section %s has no package prefix' % section)
        groups = []
        for row in rows[1:]:
            chk.check(len(row) == 7, 'table row in %s has %d cells: %s' % (section, len(row), row))
            if len(row) != 7:
                continue
            if row[0]:
                groups.append((row[0], row[1], []))
            chk.check(bool(groups), 'table in %s starts with a continuation row' % section)
            if groups:
                groups[-1][2].append((row[2] or None, row[3], row[4], row[5]))
        for address, name, fields in groups:
            registers += 1
            key = prefix + name
            single = re.fullmatch(r'0x[0-9A-F]+', address)
            repeated = re.fullmatch(r'(0x[0-9A-F]+) \+ (0x[0-9A-F]+|\d+)([a-z])', address)
            spanned = re.fullmatch(r'(0x[0-9A-F]+) to (0x[0-9A-F]+)', address)
            if single:
                got = params.get('ADDR_' + key, (None,))[0]
                chk.check(got == int(address, 16), '%s at %s in the document, %s in the package'
                          % (name, address, 'none' if got is None else '0x%04X' % got))
            elif repeated:
                base, stride = int(repeated.group(1), 16), parse_value(repeated.group(2))
                stem = re.sub(r'\[\w\]$', '', name)
                pairs = [n[:-len('_BASE')] for n in params if n.endswith('_BASE')
                         and n[:-len('_BASE')] + '_STRIDE' in params]
                found = any(params[p + '_STRIDE'][0] == stride
                            and (params[p + '_BASE'][0] == base
                                 or params[p + '_BASE'][0] + params.get('ADDR_' + stem, (-1,))[0]
                                 == base) for p in pairs)
                chk.check(found, '%s at %s matches no base and stride of the package' % (name,
                                                                                          address))
            elif spanned:
                first, last = name.split(' to ')
                chk.check(params.get('ADDR_' + prefix + first, (None,))[0] == int(spanned.group(1), 16)
                          and params.get('ADDR_' + prefix + last, (None,))[0]
                          == int(spanned.group(2), 16),
                          '%s at %s does not match the package' % (name, address))
                continue
            else:
                chk.check(False, '%s: address %s not parsed' % (name, address))
                continue

            # Fields and the reset value put together from them
            stem = re.sub(r'\[\w\]$', '', key)
            value = 0
            reset_known = True
            for kind, bits, field, reset in fields:
                m = re.fullmatch(r'(\d+)(?::(\d+))?', bits)
                chk.check(m is not None, '%s: bits %s not parsed' % (name, bits))
                if m is None:
                    continue
                high = int(m.group(1))
                low = int(m.group(2)) if m.group(2) else high
                if field:
                    # Fields shared by several registers are named after the group in the package
                    candidates = [stem + '_' + field, stem.split('_')[0] + '_' + field,
                                  stem.split('_')[-1] + '_' + field,
                                  re.sub(r'\d', '', stem) + '_' + field]
                    found = next((c for c in candidates if c + '_LSB' in params), None)
                    if found is None:
                        unmatched.append('%s.%s' % (name, field))
                    else:
                        got = (params[found + '_LSB'][0], params[found + '_W'][0])
                        chk.check(got == (low, high - low + 1), '%s.%s is bits %s in the document, '
                                  'lsb %d width %d in the package' % (name, field, bits, *got))
                if fields[0][0] == 'RW' and (kind or 'RW') == 'RW':
                    chk.check(reset != '', '%s.%s: RW field without a reset value' % (name, field))
                if reset:
                    value |= parse_value(reset) << low
                elif (kind or fields[0][0]) != 'WO':
                    reset_known = False
            if stem + '_RESET' in params:
                chk.check(reset_known and value == params[stem + '_RESET'][0],
                          '%s: reset 0x%X in the document, 0x%X in the package'
                          % (name, value, params[stem + '_RESET'][0]))
    chk.check(registers > 90, 'only %d registers found in the document tables' % registers)
    print('%d registers in the document tables, %d fields named without a package constant: %s'
          % (registers, len(unmatched), ', '.join(unmatched)))


def main():
    chk = Checker()
    for path in (PKG, BASE_PKG, CTX_PKG, HEADER, DOC):
        chk.check(os.path.isfile(path), 'missing file %s' % os.path.relpath(path, ROOT))
    if chk.failed:
        print('%d passed, %d failed' % (chk.passed, chk.failed))
        return 1

    params = parse_package(chk)
    expected = expected_header(chk, params)
    values, arrays = parse_header(chk)

    for macro, value in expected.items():
        chk.check(macro in values, '%s missing from the header' % macro)
        if macro in values:
            chk.check(values[macro] == value, '%s is 0x%X in the header, 0x%X in the package'
                      % (macro, values[macro], value))
    for macro in values:
        chk.check(macro in expected, '%s in the header has no package constant' % macro)

    stems = {n[:-len('_STRIDE')] for n in params if n.endswith('_STRIDE')}
    for stem in stems:
        chk.check('LMK_' + stem in arrays, 'array helper LMK_%s(i) missing' % stem)
        chk.check(stem + '_BASE' in params and stem + '_COUNT' in params,
                  'array %s lacks a base or a count' % stem)
    for name in arrays:
        chk.check(name[len('LMK_'):] in stems, 'helper %s has no array in the package' % name)

    check_fields(chk, params)
    check_context_fields(chk, params)
    check_compiled(chk, values, arrays, params)
    check_document(chk, params)

    print('%d passed, %d failed' % (chk.passed, chk.failed))
    return 1 if chk.failed else 0


if __name__ == '__main__':
    sys.exit(main())
