#!/usr/bin/env python3
"""Show that the register check fails on a difference planted in a copy of each of its inputs."""

import os
import shutil
import subprocess
import sys
import tempfile

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), '..', '..', '..'))
CHECK = os.path.join(ROOT, 'dv', 'tests', 'regs', 'check_header.py')

INPUTS = {
    '--package': 'rtl/pkg/lmk_reg_pkg.sv',
    '--header': 'sw/include/lmk_regs.h',
    '--document': 'doc/interface/registers.rst',
    '--tests': 'dv/tests/lmk_sys_tests.svh',
}

# DELIBERATE TEST BUGS
# Each row plants one difference in a temporary copy of one input. The product files are never
# changed. A row passes when the check exits 1 and prints the expected failure.
FAULTS = [
    ('reset value changed in the document', '--document',
     '     - 0x00010000\n     - major version', '     - 0x00010001\n     - major version',
     'VERSION: reset 0x10001 in the document'),
    ('field reset changed in the document', '--document',
     '     - GAIN\n     - 32\n', '     - GAIN\n     - 31\n',
     'AGC_CTRL: reset 0x81F01 in the document'),
    ('register row removed from the document', '--document',
     '   * - 0x0420\n     - REC_NEXT_SEQ\n     - RO\n     - 31:0\n     -\n     - 0\n'
     '     - sequence number of the next record\n', '',
     'ADDR_REC_NEXT_SEQ is in the package but not in the document'),
    ('read-only reset value changed in the document', '--document',
     '     - IDLE\n     - 1\n     - no burst outstanding\n', '     - IDLE\n     - 0\n     - no burst outstanding\n',
     'REC_STATUS: reset 0x0 in the document, 0x2 in the register tests'),
    ('read-only reset value removed from the document', '--document',
     '     - VALUE\n     - 32\n     - gain word in use\n', '     - VALUE\n     -\n     - gain word in use\n',
     'GAIN.VALUE: RO field without a reset value'),
    ('context field moved in the document', '--document',
     '   * -\n     - 8:3\n     - prn\n', '   * -\n     - 9:4\n     - prn\n',
     'SLOT_CTX_PARAM_LO_PRN is (3, 6) in the package, bits 9:4 in the document'),
    ('interrupt moved to another line in the document', '--document',
     '     - SNAP\n     - capture done\n     - 1\n', '     - SNAP\n     - capture done\n     - 2\n',
     'IRQ_LINE1_BITS is'),
    ('define missing from the header', '--header',
     '#define LMK_VERSION_VALUE 0x00010000u\n', '',
     'LMK_VERSION_VALUE missing from the header'),
    ('define value changed in the header', '--header',
     '#define LMK_SCRUB_CTRL_RESET 0x01000001u\n', '#define LMK_SCRUB_CTRL_RESET 0x01000000u\n',
     'LMK_SCRUB_CTRL_RESET is 0x1000000 in the header'),
    ('field moved in the package', '--package',
     'localparam int unsigned FE_CTRL_MASTER_LSB = 4;', 'localparam int unsigned FE_CTRL_MASTER_LSB = 5;',
     'FE_CTRL.MASTER is bits 5:4 in the document, lsb 5 width 2 in the package'),
    ('version changed in the package', '--package',
     'localparam reg_data_t VERSION_VALUE = 32\'h00010000;',
     'localparam reg_data_t VERSION_VALUE = 32\'h00010001;',
     'LMK_VERSION_VALUE is 0x10000 in the header, 0x10001 in the package'),
    ('register missing from the register tests', '--tests',
     '    add(regs, R_REC_NEXT_SEQ, "REC_NEXT_SEQ", "RO", 0, 0);\n', '',
     'REC_NEXT_SEQ at 0x0420 is not in the register tests'),
    ('read-only reset value changed in the register tests', '--tests',
     'add(regs, R_REC_STATUS, "REC_STATUS", "RO", 32\'h2, 0);',
     'add(regs, R_REC_STATUS, "REC_STATUS", "RO", 32\'h3, 0);',
     'REC_STATUS: reset 0x2 in the document, 0x3 in the register tests'),
    ('counting register given a fixed value in the register tests', '--tests',
     'add(regs, R_GPS_BLOCK, "GPS_BLOCK", "RO", 0, 0, 1\'b0);',
     'add(regs, R_GPS_BLOCK, "GPS_BLOCK", "RO", 32\'hFFFF, 0);',
     'GPS_BLOCK counts from reset in the document, but the reset test checks a fixed value'),
    ('counting rule dropped from the reset test', '--tests',
     "bit [15:0] counting[3] = '{R_SAMPLE_LO, R_GPS_BLOCK, R_GLO_BLOCK};",
     "bit [15:0] counting[2] = '{R_SAMPLE_LO, R_GPS_BLOCK};",
     'GLO_BLOCK counts from reset in the document, but the reset test does not check its rule'),
    ('writable bits narrowed in the register tests', '--tests',
     'add(regs, R_CLONE_SLOTS, "CLONE_SLOTS", "RW", 0, 32\'h33F3F);',
     'add(regs, R_CLONE_SLOTS, "CLONE_SLOTS", "RW", 0, 32\'h03F3F);',
     'CLONE_SLOTS: writable bits 0x33F3F in the document, 0x3F3F in the register tests'),
]


def main():
    clean = subprocess.run([sys.executable, CHECK], capture_output=True, text=True)
    print('unchanged inputs: exit %d' % clean.returncode)
    failures = 0 if clean.returncode == 0 else 1
    with tempfile.TemporaryDirectory() as work:
        for number, (what, option, old, new, message) in enumerate(FAULTS, 1):
            source = os.path.join(ROOT, INPUTS[option])
            with open(source) as f:
                text = f.read()
            if text.count(old) != 1:
                print('FAIL: fault %d (%s): the text to change is not found once' % (number, what))
                failures += 1
                continue
            copy = os.path.join(work, '%d_%s' % (number, os.path.basename(source)))
            shutil.copyfile(source, copy)
            with open(copy, 'w') as f:
                f.write(text.replace(old, new))
            run = subprocess.run([sys.executable, CHECK, option, copy], capture_output=True, text=True)
            caught = run.returncode == 1 and message in run.stdout
            print('%s: fault %d, %s (%s): exit %d' % ('caught' if caught else 'FAIL', number, what,
                                                      option, run.returncode))
            if not caught:
                print(run.stdout)
                failures += 1
    print('%d faults planted, %d not caught as expected' % (len(FAULTS), failures))
    return 1 if failures else 0


if __name__ == '__main__':
    sys.exit(main())
