#!/usr/bin/env bash
# =============================================================================
# mutants_draw.sh
# Draw mutant lines once and write the mutant table
# =============================================================================
# usage: scripts/mutants_draw.sh COUNT SEED FIRST_ID [FILES] >> dv/mutants/table.tsv
# Half the lines come from control logic (conditions, states, flags), half from
# datapath arithmetic. Each line takes the first operator of the fixed list
# below that it contains. FILES, a regular expression on the file path, limits
# the draw to the files of a new unit. Rows are only ever appended.
set -euo pipefail

count=${1:-30}
seed=${2:-1}
next_id=${3:-1}
files=${4:-.}
root=$(cd "$(dirname "$0")/.." && pwd)
cd "$root"

# fixed operator list: pattern, replacement
ops=(
  ' == |||| != '
  ' != |||| == '
  ' && |||| || '
  ' || |||| && '
  ' <= |||| < '
  ' >= |||| > '
  ' < |||| <= '
  ' > |||| >= '
  ' + |||| - '
  ' - |||| + '
  '>>> |||| >> '
  "1'b1|||| 1'b0"
  "1'b0|||| 1'b1"
  '(!|||| ('
)

# candidate lines: unit RTL, statements only, no declarations, comments or assertions
candidates() {
  grep -nE '(assign |<=|=)' rtl/urn_*.sv \
    | grep -vE 'urn_tdmr_pkg|urn_tdmr[23]\.sv|urn_tdmr_core|_coef_pkg|urn_ram_|urn_rst_sync' \
    | grep -vE ':\s*(//|`|localparam|parameter|input|output|logic|typedef)' \
    | grep -vE 'URN_(ASSERT|COVER)|\$error|\$display|\bfor \(' \
    | grep -E "^[^:]*($files)"
}

pick_op() {
  local text=$1
  # a nonblocking assignment's arrow is no comparison
  local body=$text
  if [[ "$text" =~ ^[[:space:]]*[A-Za-z_][A-Za-z0-9_.]*(\[[^]]*\])*[[:space:]]*\<= ]]; then
    body=${text#*<=}
  fi
  for entry in "${ops[@]}"; do
    local old=${entry%%||||*}
    local new=${entry##*||||}
    old=${old%" "}; old=${old#" "}
    new=${new%" "}; new=${new#" "}
    if [[ "$old" == "<" || "$old" == "<=" ]] && [[ "$body" != *" $old "* ]]; then
      continue
    fi
    if [[ "$text" == *" $old "* ]]; then
      printf '%s\t%s\n' " $old " " $new "
      return 0
    elif [[ "$old" == "1'b"* || "$old" == "(!" ]] && [[ "$text" == *"$old"* ]]; then
      printf '%s\t%s\n' "$old" "$new"
      return 0
    fi
  done
  return 1
}

# the unit test that owns each file
unit_test() {
  case "$(basename "$1")" in
    urn_skew*|urn_interp*)   echo test-unit-interp ;;
    urn_pdet*)               echo test-unit-pdet ;;
    urn_align_track*|urn_align_qual*) echo test-unit-track ;;
    urn_timing*|urn_align*)  echo test-unit-timing ;;
    urn_fe*)                 echo test-unit-fe ;;
    urn_comb*)               echo test-unit-comb ;;
    urn_adapt*)              echo test-unit-adapt ;;
    urn_seq*)                echo test-unit-seq ;;
    urn_obuf*)               echo test-unit-obuf ;;
    urn_mon_cap*)            echo test-unit-mon_cap ;;
    urn_regs*|urn_zone*|urn_mon*) echo test-unit-regs ;;
    *)                       echo test-top-smoke-urn_tdmr3 ;;
  esac
}

control_re='(==|!=|&&|\|\||state|_q <= 1.b|1.b[01];|\bif \()'
half=$((count / 2))
random_source() { openssl enc -aes-256-ctr -pass pass:"$seed" -nosalt < /dev/zero 2>/dev/null; }

draw() {
  local want=$1
  local n=0
  # the rest of the shuffle is read, so shuf never stops on a broken pipe
  [ "$want" -gt 0 ] || { cat > /dev/null; return 0; }
  while IFS= read -r hit; do
    local file=${hit%%:*}
    local rest=${hit#*:}
    local line=${rest%%:*}
    local text=${rest#*:}
    local pair
    pair=$(pick_op "$text") || continue
    local old=${pair%%$'\t'*}
    local new=${pair##*$'\t'}
    local text_new=${text/"$old"/"$new"}
    printf 'M%02d\t%s\t%s\t%s\t%s\t%s\tci\n' "$next_id" "$file" "$line" \
      "$(echo "$text" | sed 's/^ *//')" "$(echo "$text_new" | sed 's/^ *//')" "$(unit_test "$file")"
    next_id=$((next_id + 1))
    n=$((n + 1))
    [ "$n" -ge "$want" ] && break
  done
  cat > /dev/null
}

candidates | grep -E "$control_re" | shuf --random-source=<(random_source) | draw "$half"
next_id=$((next_id + half))
candidates | grep -vE "$control_re" | grep -E '[-+*]|>>>|<<' \
  | shuf --random-source=<(random_source) | draw "$((count - half))"
