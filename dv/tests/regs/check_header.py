#!/usr/bin/env python3
"""Check the C register header, the register section of the interface specification and the
register table of the top-level register tests against the register package."""

import argparse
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
TESTS = os.path.join(ROOT, 'dv', 'tests', 'lmk_sys_tests.svh')
TB_REGS = os.path.join(ROOT, 'dv', 'tb', 'lmk_tb_regs.svh')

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


def parse_bits(text):
    m = re.fullmatch(r'(\d+)(?::(\d+))?', text)
    if m is None:
        return None
    high = int(m.group(1))
    return high, int(m.group(2)) if m.group(2) else high


def bits_mask(high, low):
    return ((1 << (high - low + 1)) - 1) << low


def doc_tables(text):
    """Rows of every list table, with the heading of its section."""
    lines = text.splitlines()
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
                text_line = lines[index]
                if text_line.startswith('   * -'):
                    rows.append([text_line[len('   * -'):].strip()])
                elif text_line.startswith('     -') and rows:
                    rows[-1].append(text_line[len('     -'):].strip())
                index += 1
            tables.append((section, rows))
            continue
        index += 1
    return tables


def tables_with_head(text, head):
    return [(section, rows[1:]) for section, rows in doc_tables(text) if rows and rows[0] == head]


# Register tables and the package prefix of the repeated blocks they give as offsets
REGISTER_HEADS = (['Address', 'Name', 'Type', 'Bits', 'Field', 'Reset', 'Description'],
                  ['Offset', 'Name', 'Type', 'Bits', 'Field', 'Reset', 'Description'])
OFFSET_PREFIX = {'Digital front ends': 'DFE_', 'Loop profiles': ''}
OFFSET_BLOCK = {'Digital front ends': 'Antenna', 'Loop profiles': 'Profile'}

# Repeated blocks as the document introduces them, with their package names
BLOCKS = {'Antenna': 'DFE', 'Profile': 'LOOP_PROFILE', 'Slot': 'SLOT'}

# Package names shared by several registers of the document
SHARED_FIELDS = {'CTX_CORRECTED': 'COUNTER', 'CTX_UNCORRECTED': 'COUNTER',
                 'LATE_UPDATES': 'COUNTER', 'RING_OVERRUNS': 'COUNTER'}
SHARED_RESETS = {'LOOP_PLL_K1': 'LOOP_COEFF', 'LOOP_PLL_K2': 'LOOP_COEFF',
                 'LOOP_PLL_K3': 'LOOP_COEFF', 'LOOP_FLL_K1': 'LOOP_COEFF',
                 'LOOP_FLL_K2': 'LOOP_COEFF', 'LOOP_DLL_K1': 'LOOP_COEFF'}

# Reset column of a read-only register that counts from reset, with its rule in the text
COUNTING = 'counting'

# Registers whose writable bits are the rows of the interrupt table
IRQ_REGISTERS = ('IRQ_STATUS', 'IRQ_ENABLE')

# Limits and sizes that the document gives in its text, with the value each sentence yields
PROSE = [
    ('REG_DATA_W', r'through a (\d+)-bit AXI4-Lite slave', int),
    ('REG_ADDR_W', r'with a (\d+)-bit byte address', int),
    ('TIC_PERIOD_MIN', r'would leave TIC_PERIOD below ([\d,]+)', parse_value),
    ('REC_SIZE_MIN', r'would leave REC_SIZE below ([\d,]+)', parse_value),
    ('SNAP_LENGTH_MAX', r'would leave SNAP_LENGTH above ([\d,]+)', parse_value),
    ('TIC_ALIGN_W', r'bits (\d+):0 of TIC_PERIOD and TIC_FIRST_LO are not stored',
     lambda text: int(text) + 1),
    ('SLOT_CTX_WRITABLE_WORDS', r'Words 0 to (\d+) can be written', lambda text: int(text) + 1),
]

# Package constants that are not part of the register map the host sees
NOT_IN_DOCUMENT = {
    'UNIT_REGS_BASE': 'decode range of the unit registers inside the register block',
    'UNIT_REGS_END': 'decode range of the unit registers inside the register block',
    'RESP_OKAY': 'AXI response code',
    'RESP_SLVERR': 'AXI response code',
}


def check_blocks(chk, params, text, covered):
    """Base, stride and count of the repeated blocks, as the document introduces them."""
    blocks = {}
    pattern = (r'(%s) (\w) \(0 to (\d+)\) has its (?:registers|window) at (0x[0-9A-F]+) \+ '
               r'(0x[0-9A-F]+)\2\b' % '|'.join(BLOCKS))
    for m in re.finditer(pattern, text):
        stem = BLOCKS[m.group(1)]
        base, stride, count = int(m.group(4), 16), int(m.group(5), 16), int(m.group(3)) + 1
        blocks[m.group(1)] = (base, stride, count)
        for suffix, value in (('_BASE', base), ('_STRIDE', stride), ('_COUNT', count)):
            got = params.get(stem + suffix, (None,))[0]
            chk.check(got == value, '%s%s is %s in the package, %d in the document'
                      % (stem, suffix, got, value))
            covered.add(stem + suffix)
    for name in BLOCKS:
        chk.check(name in blocks, 'the document gives no base and stride for %s' % name)
    return blocks


def match_field(params, stem, field):
    """Package name of a field of a register, or None."""
    candidates = [stem + '_' + field, stem.split('_')[0] + '_' + field,
                  stem.split('_')[-1] + '_' + field, re.sub(r'\d', '', stem) + '_' + field]
    if stem in SHARED_FIELDS:
        candidates.append(SHARED_FIELDS[stem] + '_' + field)
    return next((c for c in candidates if c + '_LSB' in params), None)


def check_register_tables(chk, params, text, blocks, covered):
    """Addresses, fields and reset values of the register tables. Returns every register with its
    absolute addresses, for the check of the register tests."""
    registers = []
    count = 0
    for section, rows in doc_tables(text):
        if not rows or rows[0] not in REGISTER_HEADS:
            continue
        offsets = rows[0][0] == 'Offset'
        chk.check(not offsets or section in OFFSET_PREFIX,
                  'offset table in section %s has no package prefix' % section)
        prefix = OFFSET_PREFIX.get(section, '') if offsets else ''
        if offsets and OFFSET_BLOCK.get(section) in blocks:
            base, stride, repeat = blocks[OFFSET_BLOCK[section]]
            copies = [(base + stride * index, str(index)) for index in range(repeat)]
        else:
            copies = [(0, '')]
        groups = []
        ranges = {}
        for row in rows[1:]:
            chk.check(len(row) == 7, 'table row in %s has %d cells: %s' % (section, len(row), row))
            if len(row) != 7:
                continue
            if row[0]:
                groups.append((row[0], row[1], []))
            chk.check(bool(groups), 'table in %s starts with a continuation row' % section)
            if groups:
                groups[-1][2].append((row[2] or groups[-1][2][0][0] if groups[-1][2] else row[2],
                                      row[3], row[4], row[5], row[6]))
        for address, name, fields in groups:
            count += 1
            key = prefix + name
            stem = re.sub(r'\[\w\]$', '', key)
            instances = []
            single = re.fullmatch(r'0x[0-9A-F]+', address)
            repeated = re.fullmatch(r'(0x[0-9A-F]+) \+ (0x[0-9A-F]+|\d+)([a-z])', address)
            spanned = re.fullmatch(r'(0x[0-9A-F]+) to (0x[0-9A-F]+)', address)
            if single:
                got = params.get('ADDR_' + key, (None,))[0]
                chk.check(got == int(address, 16), '%s at %s in the document, %s in the package'
                          % (name, address, 'none' if got is None else '0x%04X' % got))
                covered.add('ADDR_' + key)
                instances = [(int(address, 16), name)]
            elif repeated:
                first, stride = int(repeated.group(1), 16), parse_value(repeated.group(2))
                letter = repeated.group(3)
                # The range of the index is given once in a table, with its first register
                m = re.search(r'\b%s \(?(?:= )?0 to (\d+)\)' % letter, fields[0][4])
                if m:
                    ranges[letter] = int(m.group(1)) + 1
                chk.check(letter in ranges, '%s: no range of %s in the table' % (name, letter))
                repeat = ranges.get(letter, 0)
                if stem + '_BASE' in params:
                    block = stem
                    got = (params[stem + '_BASE'][0], params.get(stem + '_STRIDE', (None,))[0])
                    chk.check(got == (first, stride), '%s at %s matches no base and stride of the '
                              'package' % (name, address))
                else:
                    block = next((n[:-len('_BASE')] for n in params if n.endswith('_BASE')
                                  and params.get(n[:-len('_BASE')] + '_STRIDE', (None,))[0] == stride
                                  and params[n][0] + params.get('ADDR_' + stem, (-1,))[0] == first),
                                 None)
                    chk.check(block is not None, '%s at %s matches no base and stride of the '
                              'package' % (name, address))
                    covered.add('ADDR_' + stem)
                if block is not None:
                    got = params.get(block + '_COUNT', (None,))[0]
                    chk.check(got == repeat, '%s: %d copies in the document, %s in the package'
                              % (name, repeat, got))
                    covered.update((block + '_BASE', block + '_STRIDE', block + '_COUNT'))
                instances = [(first + stride * index, re.sub(r'\[\w\]$', str(index), name))
                             for index in range(repeat)]
            elif spanned:
                first, last = name.split(' to ')
                low, high = re.fullmatch(r'(\w*?)(\d+)', first), re.fullmatch(r'(\w*?)(\d+)', last)
                chk.check(low is not None and high is not None and low.group(1) == high.group(1),
                          '%s: names not numbered alike' % name)
                if low is None or high is None:
                    continue
                stem = prefix + low.group(1)
                start = int(spanned.group(1), 16)
                numbers = range(int(low.group(2)), int(high.group(2)) + 1)
                chk.check(start + 4 * (len(numbers) - 1) == int(spanned.group(2), 16),
                          '%s: %d registers do not fill %s' % (name, len(numbers), address))
                for index, number in enumerate(numbers):
                    label = low.group(1) + str(number)
                    got = params.get('ADDR_' + prefix + label, (None,))[0]
                    chk.check(got == start + 4 * index, '%s at 0x%X in the document, %s in the '
                              'package' % (label, start + 4 * index, got))
                    covered.add('ADDR_' + prefix + label)
                    instances.append((start + 4 * index, label))
            else:
                chk.check(False, '%s: address %s not parsed' % (name, address))
                continue

            # Fields and the reset value put together from them
            value = 0
            reset_known = True
            counting = False
            parsed = []
            for kind, bits, field, reset, _ in fields:
                span = parse_bits(bits)
                chk.check(span is not None, '%s: bits %s not parsed' % (name, bits))
                if span is None:
                    continue
                high, low = span
                chk.check(high < 32 and low <= high, '%s: bits %s out of range' % (name, bits))
                chk.check(kind in ('RO', 'RW', 'W1C', 'WO', 'WC'),
                          '%s.%s: access type %s unknown' % (name, field, kind))
                parsed.append((kind, high, low, field))
                if field:
                    found = match_field(params, stem, field)
                    chk.check(found is not None, '%s.%s has no package constant' % (name, field))
                    if found is not None:
                        covered.update((found + '_LSB', found + '_W'))
                        got = (params[found + '_LSB'][0], params[found + '_W'][0])
                        chk.check(got == (low, high - low + 1), '%s.%s is bits %s in the document, '
                                  'lsb %d width %d in the package' % (name, field, bits, *got))
                if kind == 'RW':
                    chk.check(reset != '', '%s.%s: RW field without a reset value' % (name, field))
                elif kind == 'RO':
                    chk.check(reset != '', '%s.%s: RO field without a reset value' % (name, field))
                if reset == COUNTING:
                    chk.check(kind == 'RO' and len(fields) == 1,
                              '%s.%s: only a read-only register of one field can be counting'
                              % (name, field))
                    counting = True
                    reset_known = False
                elif reset:
                    try:
                        value |= parse_value(reset) << low
                    except ValueError:
                        chk.check(False, '%s.%s: reset value %s not parsed' % (name, field, reset))
                        reset_known = False
                elif kind != 'WO':
                    reset_known = False
            names = [stem + suffix for suffix in ('_RESET', '_VALUE')]
            if stem in SHARED_RESETS:
                names.append(SHARED_RESETS[stem] + '_RESET')
            constant = next((n for n in names if n in params), None)
            if constant is not None:
                covered.add(constant)
                chk.check(reset_known and value == params[constant][0],
                          '%s: reset 0x%X in the document, %s 0x%X in the package'
                          % (name, value, constant, params[constant][0]))
            elif any(kind == 'RW' for kind, _, _, _ in parsed):
                chk.check(False, '%s: writable register with no reset value in the package' % name)
            for absolute, label in instances:
                for offset, suffix in copies:
                    registers.append({'addr': offset + absolute, 'name': label + suffix,
                                      'stem': stem, 'fields': parsed,
                                      'reset': value if reset_known else None,
                                      'counting': counting,
                                      'text': ' '.join(f[4] for f in fields)})
    chk.check(count > 90, 'only %d registers found in the document tables' % count)
    return registers


def check_interrupts(chk, params, text, covered):
    """Bits and lines of the interrupt table. Returns the mask of the defined bits."""
    tables = tables_with_head(text, ['Bit', 'Name', 'Set by', 'Line'])
    chk.check(len(tables) == 1, '%d interrupt tables in the document' % len(tables))
    valid = 0
    lines = {}
    for _, rows in tables[:1]:
        for row in rows:
            chk.check(len(row) == 4 and row[0].isdigit() and row[3].isdigit(),
                      'interrupt row not parsed: %s' % row)
            if len(row) != 4 or not row[0].isdigit() or not row[3].isdigit():
                continue
            bit, name, line = int(row[0]), row[1], int(row[3])
            got = (params.get('IRQ_%s_LSB' % name, (None,))[0], params.get('IRQ_%s_W' % name, (None,))[0])
            chk.check(got == (bit, 1), 'interrupt %s is bit %d in the document, %s in the package'
                      % (name, bit, got))
            covered.update(('IRQ_%s_LSB' % name, 'IRQ_%s_W' % name))
            chk.check(not valid >> bit & 1, 'interrupt bit %d listed twice' % bit)
            valid |= 1 << bit
            lines[line] = lines.get(line, 0) | 1 << bit
    for line in sorted(set(lines) | {int(n[len('IRQ_LINE'):-len('_BITS')]) for n in params
                                     if re.fullmatch(r'IRQ_LINE\d+_BITS', n)}):
        name = 'IRQ_LINE%d_BITS' % line
        got = params.get(name, (None,))[0]
        chk.check(got == lines.get(line), '%s is %s in the package, 0x%X in the document'
                  % (name, got, lines.get(line, 0)))
        covered.add(name)
    chk.check(params.get('IRQ_VALID_BITS', (None,))[0] == valid,
              'IRQ_VALID_BITS does not match the interrupt table')
    chk.check(params.get('IRQ_SOURCES', (None,))[0] == valid.bit_length(),
              'IRQ_SOURCES does not match the interrupt table')
    covered.update(('IRQ_VALID_BITS', 'IRQ_SOURCES'))
    return valid


def check_slot_windows(chk, params, text, covered):
    """Offsets of a slot window, the split context fields and the slot command and status bits."""
    m = re.search(r'The context words are numbered ((?:\d+ [A-Z_]+(?:, | and )?)+)', text)
    chk.check(m is not None, 'the document does not number the context words')
    words = re.findall(r'(\d+) ([A-Z_]+)', m.group(1)) if m else []
    for number, word in words:
        for half, offset in (('LO', 0), ('HI', 4)):
            name = 'ADDR_SLOT_CTX_%s_%s' % (word, half)
            got = params.get(name, (None,))[0]
            chk.check(got == 8 * int(number) + offset, '%s is %s in the package, 0x%X in the document'
                      % (name, got, 8 * int(number) + offset))
            covered.add(name)

    tables = tables_with_head(text, ['Offset', 'Name', 'Type', 'Description'])
    chk.check(len(tables) == 1, '%d slot window tables in the document' % len(tables))
    units = {'loop word': 'SLOT_LOOP', 'bit synchronization word': 'SLOT_BSYNC'}
    for _, rows in tables[:1]:
        for row in rows:
            chk.check(len(row) == 4, 'slot window row not parsed: %s' % row)
            if len(row) != 4:
                continue
            offset, name = row[0], row[1]
            if re.fullmatch(r'0x[0-9A-F]+', offset):
                got = params.get('ADDR_SLOT_' + name, (None,))[0]
                chk.check(got == int(offset, 16), 'slot %s at %s in the document, %s in the package'
                          % (name, offset, got))
                covered.add('ADDR_SLOT_' + name)
                continue
            rm = re.fullmatch(r'(0x[0-9A-F]+) \+ (\d+)w', offset)
            chk.check(rm is not None, 'slot window offset %s not parsed' % offset)
            if rm is None:
                continue
            start, step = int(rm.group(1), 16), int(rm.group(2))
            if name.startswith('context word'):
                half = 4 if name.endswith('high half') else 0
                chk.check(step == 8 and start == half, 'context word offsets %s do not match '
                          'the numbering' % offset)
                continue
            unit = next((units[u] for u in units if name.startswith(u)), None)
            um = re.search(r'\(0 to (\d+)\)', name)
            chk.check(unit is not None and um is not None and step == 4,
                      'slot window row %s not understood' % name)
            if unit is None or um is None:
                continue
            got = (params.get('ADDR_' + unit, (None,))[0], params.get(unit + '_WORDS', (None,))[0])
            chk.check(got == (start, int(um.group(1)) + 1), '%s is %s in the package, %s in the '
                      'document' % (unit, got, (start, int(um.group(1)) + 1)))
            covered.update(('ADDR_' + unit, unit + '_WORDS'))

    # Split fields of the context words
    tables = tables_with_head(text, ['Half word', 'Bits', 'Field'])
    chk.check(len(tables) == 1, '%d context field tables in the document' % len(tables))
    half_word = None
    for _, rows in tables[:1]:
        for row in rows:
            hm = re.fullmatch(r'([A-Z_]+) (low|high)', row[0]) if row[0] else None
            if row[0]:
                chk.check(hm is not None, 'half word %s not parsed' % row[0])
                half_word = '%s_%s' % (hm.group(1), 'LO' if hm.group(2) == 'low' else 'HI') if hm else None
            span = parse_bits(row[1]) if len(row) == 3 else None
            fm = re.match(r'[a-z_]+', row[2]) if len(row) == 3 else None
            chk.check(half_word is not None and span is not None and fm is not None,
                      'context field row not parsed: %s' % row)
            if half_word is None or span is None or fm is None:
                continue
            name = 'SLOT_CTX_%s_%s' % (half_word, fm.group(0).upper())
            got = (params.get(name + '_LSB', (None,))[0], params.get(name + '_W', (None,))[0])
            chk.check(got == (span[1], span[0] - span[1] + 1), '%s is %s in the package, bits %s '
                      'in the document' % (name, got, row[1]))
            covered.update((name + '_LSB', name + '_W'))
    m = re.search(r'RATE_B holds the carrier step in bits (\d+:\d+) and the code step in bits '
                  r'(\d+:\d+) of the low half', text)
    chk.check(m is not None, 'the document does not place the steps of RATE_B')
    for field, bits in zip(('CARR_STEP', 'CODE_STEP'), m.groups() if m else ()):
        high, low = parse_bits(bits)
        name = 'SLOT_CTX_RATE_B_LO_' + field
        got = (params.get(name + '_LSB', (None,))[0], params.get(name + '_W', (None,))[0])
        chk.check(got == (low, high - low + 1), '%s is %s in the package, bits %s in the document'
                  % (name, got, bits))
        covered.update((name + '_LSB', name + '_W'))

    # Slot commands, status and flags
    tables = tables_with_head(text, ['Register', 'Bits', 'Field', 'Description'])
    chk.check(len(tables) == 1, '%d slot register tables in the document' % len(tables))
    register = None
    for _, rows in tables[:1]:
        for row in rows:
            register = row[0] or register
            span = parse_bits(row[1]) if len(row) == 4 else None
            chk.check(register is not None and span is not None, 'slot register row not parsed: %s'
                      % row)
            if register is None or span is None:
                continue
            name = 'SLOT_%s_%s' % (register, row[2])
            got = (params.get(name + '_LSB', (None,))[0], params.get(name + '_W', (None,))[0])
            chk.check(got == (span[1], span[0] - span[1] + 1), '%s is %s in the package, bits %s '
                      'in the document' % (name, got, row[1]))
            covered.update((name + '_LSB', name + '_W'))
            if register == 'STATUS' and row[2] == 'STATE':
                states = re.findall(r'(\d+) (\w+)', row[3])
                chk.check(len(states) == 1 << (span[0] - span[1] + 1),
                          'slot states not all named: %s' % row[3])
                for number, state in states:
                    got = params.get('SLOT_STATE_' + state.upper(), (None,))[0]
                    chk.check(got == int(number), 'slot state %s is %s in the package, %s in the '
                              'document' % (state, got, number))
                    covered.add('SLOT_STATE_' + state.upper())


def check_prose(chk, params, text, covered):
    """Limits and sizes given in the document's sentences."""
    for name, pattern, convert in PROSE:
        m = re.search(pattern, text)
        chk.check(m is not None, 'the document does not state %s' % name)
        if m is None:
            continue
        got = params.get(name, (None,))[0]
        chk.check(got == convert(m.group(1)), '%s is %s in the package, %s in the document'
                  % (name, got, convert(m.group(1))))
        covered.add(name)


def check_document(chk, params):
    """The register section of the specification against the package, both ways."""
    with open(DOC) as f:
        text = f.read()
    covered = set()
    blocks = check_blocks(chk, params, text, covered)
    registers = check_register_tables(chk, params, text, blocks, covered)
    irq_bits = check_interrupts(chk, params, text, covered)
    check_slot_windows(chk, params, text, covered)
    check_prose(chk, params, text, covered)
    for name in params:
        if name in NOT_IN_DOCUMENT or name in covered:
            continue
        chk.check(False, '%s is in the package but not in the document' % name)
    print('%d register addresses in the document, %d of %d package constants matched, %d not part '
          'of the map: %s' % (len(registers), len(covered & set(params)), len(params),
                           len(NOT_IN_DOCUMENT), ', '.join(sorted(NOT_IN_DOCUMENT))))
    return registers, irq_bits


def tb_constants(chk, params):
    """Register addresses of the testbench, by their names there."""
    constants = {}
    with open(TB_REGS) as f:
        for line in f:
            m = re.fullmatch(r'localparam bit \[15:0\] (R_\w+) = lmk_reg_pkg::(\w+);\s*', line)
            if m:
                chk.check(m.group(2) in params, '%s names %s, not in the package' % m.groups())
                constants[m.group(1)] = params.get(m.group(2), (0,))[0]
    return constants


def sv_expression(text):
    """A SystemVerilog expression of the register table as a Python one."""
    text = re.sub(r"\$sformatf\(", 'sformatf(', text)
    text = re.sub(r"(?<![\w'])'1\b", '0xFFFFFFFF', text)
    text = re.sub(r"\b\d+'h([0-9A-Fa-f_]+)", lambda m: '0x' + m.group(1).replace('_', ''), text)
    text = re.sub(r"\b\d+'b([01_]+)", lambda m: '0b' + m.group(1).replace('_', ''), text)
    text = re.sub(r"\b\d+'\(", '(', text)
    return text


def testbench_table(chk, constants):
    """Run the register table of the top-level register tests. Every line must be understood."""
    with open(TESTS) as f:
        text = f.read()
    m = re.search(r'\n( *)static function void register_table\(ref lmk_reg_entry regs\[\$\]\);\n'
                  r'(.*?)\n\1endfunction', text, re.S)
    chk.check(m is not None, 'register table not found in the system tests')
    if m is None:
        return {}, set()
    program = []
    for line in m.group(2).splitlines():
        indent = len(line) - len(line.lstrip())
        body = line.strip()
        if not body or body == 'end' or re.fullmatch(r'bit \[15:0\] \w+;', body):
            continue
        lm = re.fullmatch(r'for \(int (\w+) = (\d+); \1 < (\d+); \1\+\+\)( begin)?', body)
        am = re.fullmatch(r'(?:bit \[15:0\] )?(\w+) = (.+);', body)
        cm = re.fullmatch(r'add\(regs, (.+)\);', body)
        if lm:
            program.append(' ' * indent + 'for %s in range(%s, %s):' % lm.group(1, 2, 3))
        elif am:
            program.append(' ' * indent + '%s = %s' % (am.group(1), sv_expression(am.group(2))))
        elif cm:
            program.append(' ' * indent + 'add(%s)' % sv_expression(cm.group(1)))
        else:
            chk.check(False, 'register table line not understood: %s' % body)
    entries = {}

    def add(addr, name, access, reset, mask, check=1, minimum=0, maximum=0xFFFFFFFF):
        chk.check(addr not in entries, 'register tests list 0x%04X twice' % addr)
        entries[addr] = {'name': name, 'access': access, 'reset': reset, 'mask': mask,
                         'check': check, 'minimum': minimum, 'maximum': maximum}

    def sformatf(form, *args):
        return re.sub(r'%0d', '%d', form) % args

    scope = dict(constants, add=add, sformatf=sformatf)
    base = min(len(line) - len(line.lstrip()) for line in program) if program else 0
    try:
        exec('\n'.join(line[base:] for line in program), scope)
    except Exception as error:  # a table the translation cannot run fails the check
        chk.check(False, 'register table does not run: %s' % error)
    cm = re.search(r'bit \[15:0\] commands\[\d+\] = \'\{([^}]*)\};', text)
    chk.check(cm is not None, 'command registers of the reset test not found')
    commands = {constants.get(n.strip(), -1) for n in cm.group(1).split(',')} if cm else set()
    km = re.search(r'bit \[15:0\] counting\[\d+\] = \'\{([^}]*)\};', text)
    chk.check(km is not None, 'counting registers of the reset test not found')
    counting = {constants.get(n.strip(), -1) for n in km.group(1).split(',')} if km else set()
    return entries, commands, counting


def check_testbench(chk, params, registers, irq_bits):
    """Every register of the document is read for its reset value and written on every writable
    bit by the top-level register tests, with the access, reset value and limits of the document."""
    constants = tb_constants(chk, params)
    entries, commands, counting = testbench_table(chk, constants)
    limits = {}
    with open(DOC) as f:
        text = f.read()
    for register, word in (('TIC_PERIOD', 'below'), ('REC_SIZE', 'below'), ('SNAP_LENGTH', 'above')):
        m = re.search(r'would leave %s %s ([\d,]+)' % (register, word), text)
        if m:
            limits[register] = (word, parse_value(m.group(1)))
    compared = 0
    ruled = 0
    seen = set()
    for register in registers:
        addr, name = register['addr'], register['name']
        kinds = {kind for kind, _, _, _ in register['fields']}
        if kinds == {'WO'}:
            chk.check(addr in commands, '%s is not written by the reset test' % name)
            seen.add(addr)
            continue
        entry = entries.get(addr)
        chk.check(entry is not None, '%s at 0x%04X is not in the register tests' % (name, addr))
        if entry is None:
            continue
        seen.add(addr)
        access = 'RW' if 'RW' in kinds else ('W1C' if 'W1C' in kinds else
                                              ('WC' if 'WC' in kinds else 'RO'))
        chk.check(kinds - {'WO'} == {access} or access == 'RW' and kinds - {'WO'} <= {'RW', 'RO'},
                  '%s mixes access types %s' % (name, sorted(kinds)))
        chk.check(entry['access'] == access, '%s is %s in the document, %s in the register tests'
                  % (name, access, entry['access']))
        if register['reset'] is not None:
            compared += 1
            chk.check(entry['check'] == 1 and entry['reset'] == register['reset'],
                      '%s: reset 0x%X in the document, 0x%X%s in the register tests'
                      % (name, register['reset'], entry['reset'],
                         '' if entry['check'] else ' and not checked'))
        elif register['counting']:
            ruled += 1
            chk.check(entry['check'] == 0 and addr in counting,
                      '%s counts from reset in the document, but the reset test %s' %
                      (name, 'checks a fixed value' if entry['check'] else 'does not check its rule'))
        else:
            chk.check(False, '%s has no reset value in the document' % name)
        chk.check(addr not in counting or register['counting'],
                  '%s is checked by rule in the reset test, but the document gives no rule' % name)
        writable = 0
        for kind, high, low, _ in register['fields']:
            if kind in ('RW', 'W1C'):
                writable |= bits_mask(high, low)
        if register['stem'] in IRQ_REGISTERS:
            writable &= irq_bits
        for m in re.finditer(r'bits (\d+):(\d+) read 0', register['text']):
            writable &= ~bits_mask(int(m.group(1)), int(m.group(2)))
        if access in ('RW', 'W1C'):
            chk.check(entry['mask'] == writable, '%s: writable bits 0x%X in the document, 0x%X in '
                      'the register tests' % (name, writable, entry['mask']))
        word, limit = limits.get(register['stem'], (None, None))
        chk.check(entry['minimum'] == (limit if word == 'below' else 0),
                  '%s: minimum %d in the register tests' % (name, entry['minimum']))
        chk.check(entry['maximum'] == (limit if word == 'above' else 0xFFFFFFFF),
                  '%s: maximum %d in the register tests' % (name, entry['maximum']))
    for addr, entry in entries.items():
        chk.check(addr in seen, '%s at 0x%04X in the register tests is not in the document'
                  % (entry['name'], addr))
    unchecked = [r['name'] for r in registers
                 if r['reset'] is None and not r['counting'] and {k for k, _, _, _ in r['fields']} != {'WO'}]
    print('%d registers of the document in the register tests, %d reset values compared, %d counting '
          'from reset checked by their rule, %d with no reset value in the document'
          % (len(seen), compared, ruled, len(unchecked)))


def parse_args():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument('--package', default=PKG, help='register package')
    parser.add_argument('--base-package', default=BASE_PKG, help='shared package with named sizes')
    parser.add_argument('--context-package', default=CTX_PKG, help='context package')
    parser.add_argument('--header', default=HEADER, help='C register header')
    parser.add_argument('--document', default=DOC, help='register section of the specification')
    parser.add_argument('--tests', default=TESTS, help='system tests with the register table')
    parser.add_argument('--tb-regs', default=TB_REGS, help='register names of the testbench')
    return parser.parse_args()


def main():
    global PKG, BASE_PKG, CTX_PKG, HEADER, DOC, TESTS, TB_REGS
    args = parse_args()
    PKG, BASE_PKG, CTX_PKG = args.package, args.base_package, args.context_package
    HEADER, DOC, TESTS, TB_REGS = args.header, args.document, args.tests, args.tb_regs

    chk = Checker()
    for path in (PKG, BASE_PKG, CTX_PKG, HEADER, DOC, TESTS, TB_REGS):
        chk.check(os.path.isfile(path), 'missing file %s' % path)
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
    registers, irq_bits = check_document(chk, params)
    check_testbench(chk, params, registers, irq_bits)

    print('%d passed, %d failed' % (chk.passed, chk.failed))
    return 1 if chk.failed else 0


if __name__ == '__main__':
    sys.exit(main())
