#!/usr/bin/env bash
# usage: alp_build_prog.sh OUT_PREFIX STACKS SOURCE...
set -euo pipefail
out=$1
stacks=$2
shift 2
root=$(cd "$(dirname "$0")/../.." && pwd)
cc=${RISCV_CC:-riscv64-unknown-elf-gcc}
objcopy=${RISCV_OBJCOPY:-riscv64-unknown-elf-objcopy}
nm=${RISCV_NM:-riscv64-unknown-elf-nm}
mkdir -p "$(dirname "$out")"
"$cc" -march=rv64imafd_zicsr_zifencei_zicbom -mabi=lp64d -mcmodel=medany \
  -O2 -g -nostdlib -nostartfiles -ffreestanding -fno-tree-loop-distribute-patterns \
  -fno-common -Wall -Werror -I"$root/dv/sw" -T "$root/dv/sw/alp.ld" \
  -DALP_THREADS="$stacks" -Wl,--defsym=ALP_STACKS="$stacks" -Wl,--no-warn-rwx-segments \
  "$root/dv/sw/alp_crt0.S" "$root/dv/sw/alp_rt.c" "$@" -lgcc -o "$out.elf"
"$objcopy" -O binary "$out.elf" "$out.bin"
"$nm" -n "$out.elf" >"$out.sym"
