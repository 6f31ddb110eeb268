#!/usr/bin/env bash
# compares every value of include/jfh_regs.h with the RTL packages for one build
set -uo pipefail
build=$1
out=$2
here=$(cd "$(dirname "$0")" && pwd)
root=$(cd "$here/../.." && pwd)
header=$root/include/jfh_regs.h
mkdir -p "$out"
define=$(sed -n 's/^+define+//p' "$root/rtl/jfh_$build.f" | head -1)

fail() {
  echo "$1"
  echo "FAIL header_$build"
  exit 1
}

# every constant of the address package has a line in the dump
for name in $(sed -nE 's/^ *localparam +[^=]* ([A-Z0-9_]+) *=.*/\1/p' "$root/rtl/jfh_reg_pkg.sv"); do
  grep -q "jfh_reg_pkg::$name\b" "$here/jfh_regs_dump.sv" || fail "jfh_reg_pkg::$name is not compared"
done

# header side, one line per object-like macro
{
  echo '#include <stdio.h>'
  echo '#include "jfh_regs.h"'
  echo 'int main(void) {'
  sed -nE 's/^#define (JFH_[A-Z0-9_]+)[ \t]+.*/\1/p' "$header" | sort -u | while read -r name; do
    echo "  printf(\"$name 0x%llx\\n\", (unsigned long long)($name));"
  done
  echo '  printf("JFH_LINE_REG_LAST 0x%llx\n",'
  echo '         (unsigned long long)JFH_LINE_REG(JFH_NRX - 1u, JFH_LINE_OVERFLOWS + JFH_HI_OFFSET));'
  echo '  printf("JFH_FEED_REG_LAST 0x%llx\n",'
  echo '         (unsigned long long)JFH_FEED_REG(JFH_NFEEDS - 1u, JFH_FEED_LOST + JFH_HI_OFFSET));'
  echo '  return 0;'
  echo '}'
} >"$out/dump.c"
gcc -std=c99 -O2 -Wall -Wextra -Werror ${define:+-D$define} -I"$root/include" \
  "$out/dump.c" -o "$out/dump_c" || fail "header does not compile"
"$out/dump_c" | sort >"$out/header.txt"

# rtl side
verilator --binary -j 4 -Wno-lint ${define:++define+$define} -Mdir "$out/sv" --top-module jfh_regs_dump \
  -o dump "$root/rtl/jfh_pkg.sv" "$root/rtl/jfh_reg_pkg.sv" "$root/rtl/jfh_csr_pkg.sv" \
  "$here/jfh_regs_dump.sv" >"$out/verilator.log" 2>&1 || fail "dump does not build"
"$out/sv/dump" | grep '^JFH_' | sort >"$out/rtl.txt"

[ -s "$out/rtl.txt" ] || fail "no values from the rtl"
diff -u "$out/rtl.txt" "$out/header.txt" || fail "header and rtl differ"
echo "PASS header_$build"
