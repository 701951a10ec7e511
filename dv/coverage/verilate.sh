#!/usr/bin/env bash
set -euo pipefail

# OUTPUT OF THIS BUILD
top=""
mdir="obj_dir"
out=""
args=("$@")
for ((i = 0; i < ${#args[@]}; i++)); do
  case "${args[i]}" in
    --top-module | -top-module | --top) top="${args[i + 1]}" ;;
    --Mdir | -Mdir) mdir="${args[i + 1]}" ;;
    -o) out="${args[i + 1]}" ;;
  esac
done
if [ -z "$top" ]; then
  echo "verilate.sh: no --top-module in the build command" >&2
  exit 1
fi
if [ -z "$out" ]; then
  bin="$mdir/V$top"
elif [[ "$out" == /* ]]; then
  bin="$out"
else
  bin="$mdir/$out"
fi

# MODEL SELF-TESTS
# COVERAGE_PLAIN names the testbenches that are built as they are.
for plain in ${COVERAGE_PLAIN:-}; do
  if [ "$top" = "$plain" ]; then
    exec "${COVERAGE_VERILATOR:-verilator}" "$@"
  fi
done

# SLOW CODE AT -O0
# Coverage puts tens of thousands of point registrations into the one-time
# constructors, and gcc at -O1 had not finished those of tb_top after 40
# minutes. They are compiled at -O0 instead. A -CFLAGS level would apply to
# every object after OPT_SLOW, so it moves to OPT_FAST and OPT_GLOBAL.
build=()
for ((i = 0; i < ${#args[@]}; i++)); do
  if [ "${args[i]}" = "-CFLAGS" ] && [[ "${args[i + 1]:-}" =~ ^-O[0-3s]$ ]]; then
    build+=(-MAKEFLAGS "OPT_FAST=${args[i + 1]} OPT_GLOBAL=${args[i + 1]}")
    i=$((i + 1))
  else
    build+=("${args[i]}")
  fi
done
build+=(-MAKEFLAGS "OPT_SLOW=-O0")

# COVERAGE BUILD
# COVERAGE_BIND_<top> names the cover point files bound into that testbench.
bind_var="COVERAGE_BIND_$top"
extra=(${!bind_var:-})
# shellcheck disable=SC2086
"${COVERAGE_VERILATOR:-verilator}" $COVERAGE_FLAGS "${build[@]}" "${extra[@]}"

# RUN WRAPPER
# Every run writes its own data file, because one binary runs several seeds
# or several test groups at once, and Verilator's default file name is
# coverage.dat in the working folder.
mkdir -p "$COVERAGE_DATA"
bin_dir=$(cd "$(dirname "$bin")" && pwd)
bin_name=$(basename "$bin")

# A rebuild with unchanged C++ does not relink, so the wrapper may still be
# in place. Moving it over the binary would make it call itself.
if [ "$(head -c 4 "$bin_dir/$bin_name" | tr -d '\177')" = "ELF" ]; then
  mv -f "$bin_dir/$bin_name" "$bin_dir/$bin_name.cov"
fi
# A run that fails stops in $fatal before it writes its data. Its test
# reports the failure, so its empty file is removed, and an empty file left
# behind still means a run that passed without writing its data.
cat > "$bin_dir/$bin_name" <<EOF
#!/usr/bin/env bash
data=\$(mktemp --suffix=.dat "$COVERAGE_DATA/$top.XXXXXX")
"$bin_dir/$bin_name.cov" "\$@" "+verilator+coverage+file+\$data"
status=\$?
[ \$status -eq 0 ] || [ -s "\$data" ] || rm -f "\$data"
exit \$status
EOF
chmod +x "$bin_dir/$bin_name"
