#!/usr/bin/env bash
# Writes arl_lpm_values.svh into the given folder from the values that sw/arl_lpm.h gives the C compiler
set -eu
cd "$(dirname "$0")/../../.."
out=$1
header=sw/arl_lpm.h
cc=${CC:-cc}
mkdir -p "$out"

# Index ranges of the register macros that take an argument. A new one stops the build here
# until its range is added, so that none of its offsets goes unchecked.
declare -A first=([ARL_REG_ELOG_INFO]=0 [ARL_REG_ELOG_ADDR]=0 [ARL_REG_SPARE_LEVEL]=1)
declare -A last=([ARL_REG_ELOG_INFO]='ARL_ELOG_ENTRIES - 1u' [ARL_REG_ELOG_ADDR]='ARL_ELOG_ENTRIES - 1u'
  [ARL_REG_SPARE_LEVEL]='ARL_SPARE_LEVELS')

# Every macro of the header, from the preprocessor itself
"$cc" -E -dM -include "$header" -x c /dev/null | grep '^#define ARL_' | sort >"$out/macros.txt"

{
  echo '#include <stdio.h>'
  echo "#include \"$(basename "$header")\""
  echo 'int main(void)'
  echo '{'
  echo '    unsigned n;'
  while read -r _ name body; do
    if [[ $name == *'('* ]]; then
      base=${name%%(*}
      [[ $base == ARL_REG_* ]] || continue
      if [ -z "${first[$base]:-}" ]; then
        echo "generate.sh: no index range for $base in $header" >&2
        exit 1
      fi
      echo "    for (n = ${first[$base]}; n <= ${last[$base]}; n++)"
      echo "        printf(\"header_values[\\\"$base(%u)\\\"] = 64'h%llx;\\n\", n,"
      echo "               (unsigned long long)($base(n)));"
    elif [ -n "$body" ] && [ "$name" != ARL_LPM_H ]; then
      echo "    printf(\"header_values[\\\"$name\\\"] = 64'h%llx;\\n\", (unsigned long long)($name));"
    fi
  done <"$out/macros.txt"
  echo '    return 0;'
  echo '}'
} >"$out/arl_lpm_values.c"

"$cc" -std=c99 -Wall -Wextra -Werror -pedantic -I "$(dirname "$header")" -o "$out/arl_lpm_values" "$out/arl_lpm_values.c"
"$out/arl_lpm_values" >"$out/arl_lpm_values.svh.tmp"
mv "$out/arl_lpm_values.svh.tmp" "$out/arl_lpm_values.svh"
