#!/usr/bin/env python3
# checks that every output bit of each named module comes straight from a flop
# run from the repository root: HWK_ROOT=$PWD python3 syn/registered_outputs.py hwk_corr_nco ...
import json
import os
import subprocess
import sys
import tempfile

FLOPS = {'$dff', '$adff', '$dffe', '$adffe', '$sdff', '$sdffe', '$sdffce', '$aldff', '$aldffe',
         '$dffsr', '$dffsre'}

root = os.environ.get('HWK_ROOT', os.getcwd())
failed = 0
with tempfile.TemporaryDirectory() as work:
    for top in sys.argv[1:]:
        netlist = os.path.join(work, top + '.json')
        script = (f'read_slang -D SYNTHESIS --ignore-assertions -I rtl/common -f rtl/hwk_top.f '
                  f'syn/fakeram_blackbox.sv --top {top}; hierarchy -top {top}; proc; flatten; '
                  f'opt_clean; write_json {netlist}')
        subprocess.run(['yosys', '-q', '-p', script], check=True, cwd=root,
                       env=dict(os.environ, HWK_ROOT=root))
        module = json.load(open(netlist))['modules'][top]
        driver = {}
        for cell in module['cells'].values():
            for port, bits in cell['connections'].items():
                if cell['port_directions'].get(port) == 'output':
                    for bit in bits:
                        driver[bit] = cell['type']
        for name, port in module['ports'].items():
            if port['direction'] != 'output':
                continue
            kinds = {driver.get(bit, 'a port or wire') for bit in port['bits'] if isinstance(bit, int)}
            if kinds - FLOPS:
                failed += 1
                print(f'{top}.{name}: driven by {", ".join(sorted(kinds - FLOPS))}')
        print(f'{top}: outputs checked')
sys.exit(1 if failed else 0)
