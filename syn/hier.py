#!/usr/bin/env python3
# ============================================================================
# hier.py : run plan and netlist stitch of bottom-up synthesis
# ============================================================================

import argparse
import glob
import hashlib
import json
import os
import re
import subprocess
import sys
import tempfile

TOP = 'frc_top'

# ----------------------------------------------------------------------------
# Sources
# ----------------------------------------------------------------------------
MODULE_RE = re.compile(r'^\s*module\s+(\w+)', re.M)
PACKAGE_RE = re.compile(r'^\s*package\s+(\w+)', re.M)
IMPORT_RE = re.compile(r'\b(\w+)::')
INSTANCE_RE = re.compile(r'^\s*(\w+)\s+(?:#\s*\(|\w+\s*(?:\[[^\]]*\]\s*)?\()', re.M)


def read_file_list(root, build):
    files = []
    defines = []
    with open(os.path.join(root, 'rtl', f'frc_{build}.f')) as handle:
        for line in handle:
            line = line.strip()
            if line.startswith('+define+'):
                defines.append(line[len('+define+'):])
            elif line.endswith('.sv'):
                files.append(os.path.join(root, 'rtl', line))
    return files, defines


class Sources:
    def __init__(self, root, build):
        self.root = root
        self.build = build
        self.files, self.defines = read_file_list(root, build)
        self.module_file = {}
        self.packages = {}
        self.imports = {}
        self.instances = {}
        for path in self.files:
            with open(path) as handle:
                text = handle.read()
            for name in PACKAGE_RE.findall(text):
                self.packages[name] = path
            self.imports[path] = set(IMPORT_RE.findall(text))
            for name in MODULE_RE.findall(text):
                if name in self.module_file:
                    raise SystemExit(f'hier.py: module {name} is defined twice in the '
                                     f'{build} build')
                self.module_file[name] = path
                self.instances[name] = set(INSTANCE_RE.findall(text))
        for name in self.instances:
            self.instances[name] &= set(self.module_file)
            self.instances[name].discard(name)

    def walk(self, module, listed):
        # Modules synthesized inside this run, and the listed ones it blackboxes
        inside = {module}
        children = set()
        stack = [module]
        while stack:
            for child in self.instances[stack.pop()]:
                if child in listed:
                    children.add(child)
                elif child not in inside:
                    inside.add(child)
                    stack.append(child)
        return inside, children

    def used_packages(self, files):
        # Packages these files name, and the packages those name
        used = set()
        stack = [name for path in files for name in self.imports[path]]
        while stack:
            name = stack.pop()
            if name in self.packages and name not in used:
                used.add(name)
                stack.extend(self.imports[self.packages[name]])
        return sorted(self.packages[name] for name in used)

    def slang_command(self):
        command = ['slang', '--quiet', '-D', 'SYNTHESIS', '-D', 'FRC_ASAP7_MACROS',
                   '-I', os.path.join(self.root, 'rtl', 'common')]
        for define in self.defines:
            command += ['-D', define]
        return command + self.files + [os.path.join(self.root, 'rtl', 'common',
                                                    'frc_asap7_macros.sv')]


def read_module_list(path):
    modules = []
    with open(path) as handle:
        for line in handle:
            line = line.split('#')[0].strip()
            if line:
                modules.append(line)
    return modules


def listed_modules(root, build, module_list):
    sources = Sources(root, build)
    known = set(sources.module_file)
    for other in ('tv', 'gaming'):
        if other != build:
            known |= set(Sources(root, other).module_file)
    listed = []
    for module in read_module_list(module_list):
        if module not in known:
            raise SystemExit(f'hier.py: listed module {module} is defined in no build')
        if module == TOP:
            raise SystemExit(f'hier.py: {TOP} is always run and must not be listed')
        if module in sources.module_file and module not in listed:
            listed.append(module)
    return sources, listed


# ----------------------------------------------------------------------------
# Run plan
# ----------------------------------------------------------------------------
def file_digest(digest, path, root='/'):
    # Paths enter relative to the checkout, so that another clone of the
    # same sources gets the same key.
    digest.update(os.path.relpath(path, root).encode() + b'\0')
    with open(path, 'rb') as handle:
        digest.update(handle.read())


def flow_identity():
    digest = hashlib.sha256()
    flow_home = os.environ.get('FLOW_HOME', '')
    for path in sorted(glob.glob(os.path.join(flow_home, 'scripts', 'synth*'))):
        file_digest(digest, path)
    file_digest(digest, os.path.join(flow_home, 'platforms', 'asap7', 'config.mk'))
    version = subprocess.run(['yosys', '-V'], capture_output=True, text=True).stdout
    digest.update(version.encode())
    return digest.hexdigest()


def plan(args):
    sources, listed = listed_modules(args.root, args.build, args.modules)
    reachable, _ = sources.walk(TOP, set())
    for module in listed:
        if module not in reachable:
            raise SystemExit(f'hier.py: listed module {module} is not below {TOP}')

    # The key covers every input of the run, so a matching key lets the
    # netlist of an earlier run stand.
    flow = flow_identity()
    syn = os.path.join(args.root, 'syn')
    # The file list enters by its defines, and the packages by what the
    # module's own files import, so that a change in another unit leaves
    # this key alone.
    common = [os.path.join(syn, 'config.mk'), os.path.join(syn, 'frc.sdc'),
              os.path.join(args.root, 'rtl', 'common', 'frc_asap7_macros.sv')]
    common += sorted(glob.glob(os.path.join(args.root, 'rtl', 'common', '*.svh')))
    defines = ' '.join(sorted(sources.defines))
    for module in listed + [TOP]:
        inside, children = sources.walk(module, set(listed) - {module})
        digest = hashlib.sha256(f'{module} {args.build} {" ".join(sorted(children))} '
                                f'{defines} {flow}\n'.encode())
        files = sorted({sources.module_file[name] for name in inside | children})
        for path in common + sources.used_packages(files) + files:
            file_digest(digest, path, args.root)
        print(module, digest.hexdigest()[:16], ','.join(sorted(children)) or '-')


# ----------------------------------------------------------------------------
# Netlists
# ----------------------------------------------------------------------------
NETLIST_MODULE_RE = re.compile(r'^module\s+(\\\S+|\w+)\s*\(.*?^endmodule\s*$', re.M | re.S)
CELL_RE = re.compile(r'^\s+(\\\S+|[A-Za-z_]\w*)\s+(?:#\(|\\\S+\s+\(|[A-Za-z_][\w$]*\s*\()',
                     re.M)
PARAMETERS_RE = r'^(\s+){name}\s+#\(\s*((?:\.\w+\([^()]*\)\s*,?\s*)*)\)\s+'
VALUE_RE = re.compile(r"^(\d+)'s?([bdhoBDHO])([0-9a-fA-F_]+)$")
NETLIST_KEYWORDS = {'input', 'output', 'inout', 'wire', 'reg', 'assign', 'module'}


def token(name):
    return name if re.fullmatch(r'[A-Za-z_]\w*', name) else '\\' + name + ' '


def read_netlist(path):
    with open(path) as handle:
        text = handle.read()
    return {match.group(1).lstrip('\\'): match.group(0)
            for match in NETLIST_MODULE_RE.finditer(text)}


def cell_types(text):
    body = text.split(';', 1)[1]
    return {name.lstrip('\\') for name in CELL_RE.findall(body)} - NETLIST_KEYWORDS


def rename(text, old, new):
    pattern = re.escape(token(old).rstrip()) + r'(?=[\s(])'
    text = re.sub(r'^(module\s+)' + pattern, lambda match: match.group(1) + token(new).rstrip(),
                  text, flags=re.M)
    return re.sub(r'^(\s+)' + pattern + r'(?=\s+[#\\A-Za-z_])',
                  lambda match: match.group(1) + token(new).rstrip(), text, flags=re.M)


def value(text):
    text = text.strip()
    match = VALUE_RE.match(text)
    if match:
        base = {'b': 2, 'd': 10, 'h': 16, 'o': 8}[match.group(2).lower()]
        return int(match.group(3).replace('_', ''), base)
    if text.isdigit():
        return int(text)
    return text


def default_parameters(sources, module):
    with tempfile.TemporaryDirectory() as folder:
        path = os.path.join(folder, 'ast.json')
        # slang may report errors in branches that synthesis never elaborates,
        # so its exit status is ignored and only the dump is read.
        subprocess.run(sources.slang_command() + ['--top', module, '--ast-json', path,
                                                  '--ast-json-scope', module],
                       capture_output=True)
        if not os.path.exists(path):
            raise SystemExit(f'hier.py: slang gave no parameters of {module}')
        with open(path) as handle:
            tree = json.load(handle)
    return {member['name']: value(member['value']) for member in tree['body']['members']
            if member.get('kind') == 'Parameter' and not member.get('isLocal')}


def check_parameters(sources, listed, modules):
    # A blackbox takes its ports from the default parameters, so an instance
    # that overrides them would link to a netlist of other widths.
    defaults = {}
    problems = []
    for name, (run, text) in modules.items():
        for child in listed:
            pattern = re.compile(PARAMETERS_RE.format(name=re.escape(child)) +
                                 r'(\\\S+|\w+)', re.M)
            for match in pattern.finditer(text):
                if child not in defaults:
                    defaults[child] = default_parameters(sources, child)
                given = dict(re.findall(r'\.(\w+)\(([^()]*)\)', match.group(2)))
                # Local parameters are listed as well and are left out
                for parameter in sorted(set(given) & set(defaults[child])):
                    given_value = value(given[parameter])
                    if defaults[child][parameter] != given_value:
                        problems.append(f'{name} ({run} run) instantiates {child} as '
                                        f'{match.group(3)} with {parameter} = {given_value}, '
                                        f'but {child} is synthesized with its default '
                                        f'{defaults[child][parameter]}')
            text = pattern.sub(lambda match: match.group(1) + child + ' ' + match.group(3), text)
        modules[name] = (run, text)
    return problems


# ----------------------------------------------------------------------------
# Stitch
# ----------------------------------------------------------------------------
def stitch(args):
    sources, listed = listed_modules(args.root, args.build, args.modules)
    runs = dict(entry.split('=', 1) for entry in args.netlist)
    problems = []
    modules = {}
    order = [module for module in listed + [TOP] if module in runs]
    for run in order + sorted(set(runs) - set(order)):
        found = read_netlist(runs[run])
        if run not in found:
            problems.append(f'netlist of the {run} run does not define {run}')
        for name in list(found):
            if name != run and name in listed + [TOP]:
                problems.append(f'the {run} run defines the listed module {name}')
                del found[name]
            elif name in modules:
                # Two runs may each hold a helper of the same name, so the
                # later one is renamed rather than dropped.
                new = f'{name}_{run}'
                if new in modules or new in found:
                    problems.append(f'{name} is defined by the {modules[name][0]} and {run} '
                                    f'runs and cannot be renamed to {new}')
                    continue
                print(f'hier.py: {name} of the {run} run is renamed to {new}')
                found = {other if other != name else new: rename(text, name, new)
                         for other, text in found.items()}
        for name, text in found.items():
            modules[name] = (run, text)

    problems += check_parameters(sources, listed, modules)
    for problem in problems:
        print('hier.py: ' + problem)
    if problems:
        return 1

    # Only the chip and its units are timed, so only they get a netlist that
    # holds everything below them. A run without the top writes its own.
    os.makedirs(args.out, exist_ok=True)
    uses = {name: cell_types(text) & set(modules) for name, (_, text) in modules.items()}
    timed = list(runs)
    if TOP in runs:
        timed = [TOP] + sorted(sources.walk(TOP, set(listed))[1] & set(runs))
    for run in timed:
        below = [run]
        for name in below:
            below += sorted(uses[name] - set(below))
        with open(os.path.join(args.out, f'{run}.v'), 'w') as handle:
            handle.write(f'// Generated by syn/hier.py from the netlists of: '
                         f'{", ".join(sorted({modules[name][0] for name in below}))}\n\n')
            for name in reversed(below):
                handle.write(modules[name][1] + '\n\n')
    return 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('command', choices=['plan', 'stitch'])
    parser.add_argument('--root', required=True)
    parser.add_argument('--build', required=True)
    parser.add_argument('--modules', required=True)
    parser.add_argument('--out')
    parser.add_argument('--netlist', nargs='*', default=[], help='MODULE=PATH of each run')
    args = parser.parse_args()
    if args.command == 'plan':
        return plan(args)
    return stitch(args)


if __name__ == '__main__':
    sys.exit(main())
