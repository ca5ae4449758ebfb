#!/usr/bin/env bash
# Usage: dv/mutants/draw.sh SEED COUNT FILE...
# Appends COUNT new rows to dv/mutants/mutants.tsv, half on control lines and
# half on datapath lines of the given RTL files. Run from the repository root.
set -euo pipefail

if [ $# -lt 3 ]; then
  echo "usage: $0 SEED COUNT FILE..." >&2
  exit 2
fi

seed=$1
count=$2
shift 2
table=dv/mutants/mutants.tsv
unit_tests=dv/mutants/unit_tests.tsv
work=$(mktemp -d)
trap 'rm -rf "$work"' EXIT

# RANDOM SOURCE
# shuf reads its randomness from a stream made from the seed, so a draw is
# repeatable on any machine with the same files.
random_stream() {
  openssl enc -aes-256-ctr -pass pass:"$1" -nosalt -pbkdf2 -iter 1 </dev/zero 2>/dev/null
}

# TABLE HEADER
if [ ! -f "$table" ]; then
  {
    echo "# Deliberate test bugs. Each row is a one-line fault in the RTL that dv/mutants/run.sh"
    echo "# applies to a copy of rtl/ under build/mutants/<id>/ and runs against the named test."
    echo "# The RTL in rtl/ is never changed. Rows are drawn by dv/mutants/draw.sh and only added."
    echo "# A row leaves the table only when its line is gone or the mutant does not build."
    printf 'id\tfile\tline\tunit\tclass\told\tnew\ttest\n'
  } >"$table"
fi

# CANDIDATE LINES
# Declarations, comments, directives and lines with a tab are never drawn.
# A line is control when it has a condition (if, case, a ?: select) or when
# the name it assigns is a handshake, state, counter or flag name. Every
# other line with an operator below is datapath.
control_re='(^|[^A-Za-z0-9_])(if|case|casez)[^A-Za-z0-9_]|\?|^[[:space:]]*(assign[[:space:]]+|wire[[:space:]]+(\[[^]]*\][[:space:]]*)?)?[A-Za-z0-9_]*(valid|ready|busy|full|empty|last|first|count|cnt|ptr|state|credit|pend|cancel|cut|free|grant|stall|hold|done|flag|sel|_en|_we|req|ack|wait|head|tail|level|alloc|issue|rel)[A-Za-z0-9_]*(\[[^]]*\])?[[:space:]]*<?='
skip_re='^[[:space:]]*($|//|/\*|\*|`|(module|endmodule|input|output|inout|localparam|parameter|genvar|integer|function|endfunction|task|endtask|generate|endgenerate)([^A-Za-z0-9_]|$)|(begin|end|else|endcase|default:)[[:space:]]*(begin)?[[:space:]]*(//.*)?$|(wire|reg)[^=]*$)'

# One fault per operator: its name, a Perl pattern and the replacement.
op_names=(eq ne land lor lt gt inc dec one zero band bor)
op_patterns=(
  '(?<![=!<>])==(?!=)'
  '!=(?!=)'
  '&&'
  '\|\|'
  '(?<![<=])<(?![<=])'
  '(?<![-=>])>(?![>=])'
  '\+(\s*)1\b'
  '-(\s*)1\b(?!\s*:)'
  "1'b1"
  "1'b0"
  '(?<![&])&(?![&])'
  '(?<![|])\|(?![|])'
)
op_replaces=('!=' '==' '||' '&&' '<=' '>=' '-${1}1' '+${1}1' "1'b0" "1'b1" '|' '&')
nba_pattern='^\s*[A-Za-z_]\w*(\[[^\]]*\])*\s*<=\s*[^;]+;\s*$'

op_index() {
  local k
  for k in "${!op_names[@]}"; do
    if [ "${op_names[$k]}" = "$1" ]; then
      echo "$k"
      return
    fi
  done
}

# Applies operator NAME at occurrence NTH of a line. ninv inverts the
# right-hand side of a nonblocking assignment.
mutate() {
  local text=$1 name=$2 nth=$3 k
  if [ "$name" = ninv ]; then
    LINE="$text" perl -e '$_ = $ENV{LINE}; s/<=\s*(.*?);(\s*)$/<= ~($1);$2/; print'
    return
  fi
  k=$(op_index "$name")
  LINE="$text" PATTERN="${op_patterns[$k]}" REPLACE="${op_replaces[$k]}" NTH="$nth" perl -e '
    $_ = $ENV{LINE}; my $n = 0; my $p = $ENV{PATTERN}; my $r = $ENV{REPLACE};
    s{$p}{ $n++ == $ENV{NTH} ? eval(q{"} . $r . q{"}) : $& }ge; print'
}

occurrences() {
  local text=$1 name=$2 k
  if [ "$name" = ninv ]; then
    echo 1
    return
  fi
  k=$(op_index "$name")
  LINE="$text" PATTERN="${op_patterns[$k]}" perl -e 'my $n = () = ($ENV{LINE} =~ /$ENV{PATTERN}/g); print "$n\n"'
}

# emb_red_fin.v belongs to emb_red when rtl/units/emb_red.v exists.
unit_of() {
  local base prefix
  base=$(basename "$1" .v)
  prefix=$(echo "$base" | cut -d_ -f1-2)
  if [ -f "rtl/units/$prefix.v" ]; then
    echo "$prefix"
  else
    echo "$base"
  fi
}

test_of() {
  local unit=$1 found
  found=$(awk -F'\t' -v unit="$unit" '!/^#/ && $1 == unit { print $2; exit }' "$unit_tests")
  if [ -z "$found" ]; then
    found=$(awk -F'\t' '!/^#/ && $1 == "*" { print $2; exit }' "$unit_tests")
  fi
  echo "$found"
}

# One Perl pass a file, because a process per line and operator takes minutes.
candidates() {
  local file=$1 taken names patterns
  taken=$(awk -F'\t' -v f="$file" '!/^#/ && $2 == f { print $3 }' "$table")
  names=$(printf '%s\n' "${op_names[@]}")
  patterns=$(printf '%s\n' "${op_patterns[@]}")
  FILE="$file" TAKEN="$taken" NAMES="$names" PATTERNS="$patterns" SKIP="$skip_re" \
    CONTROL="$control_re" NBA="$nba_pattern" WORK="$work" perl -e '
    my @names = split /\n/, $ENV{NAMES};
    my @patterns = split /\n/, $ENV{PATTERNS};
    my %taken = map { $_ => 1 } split /\n/, $ENV{TAKEN};
    my ($skip, $control, $nba) = ($ENV{SKIP}, $ENV{CONTROL}, $ENV{NBA});
    open(my $in, "<", $ENV{FILE}) or die "draw: cannot read $ENV{FILE}\n";
    open(my $ctl, ">>", "$ENV{WORK}/control") or die;
    open(my $dat, ">>", "$ENV{WORK}/datapath") or die;
    my $number = 0;
    while (my $text = <$in>) {
      $number++;
      chomp $text;
      next if $text =~ /\t/ || $text =~ /$skip/ || $taken{$number};
      my @ops = grep { $text =~ /$patterns[$_]/ } 0 .. $#patterns;
      my $ops = join("", map { "$names[$_] " } @ops);
      $ops .= "ninv " if $text =~ /$nba/;
      next if $ops eq "";
      my $out = ($text =~ /$control/) ? $ctl : $dat;
      print $out "$ENV{FILE}\t$number\t$ops\n";
    }'
}

for file in "$@"; do
  if [ ! -f "$file" ]; then
    echo "draw: no file $file" >&2
    exit 1
  fi
  candidates "$file"
done
touch "$work/control" "$work/datapath"

# DRAW
control_count=$(((count + 1) / 2))
datapath_count=$((count - control_count))
control_total=$(wc -l <"$work/control")
datapath_total=$(wc -l <"$work/datapath")

# A file short of one class gives the rest of its count to the other class.
if [ "$control_count" -gt "$control_total" ]; then
  control_count=$control_total
  datapath_count=$((count - control_count))
elif [ "$datapath_count" -gt "$datapath_total" ]; then
  datapath_count=$datapath_total
  control_count=$((count - datapath_count))
fi
shuf -n "$control_count" --random-source=<(random_stream "$seed:control") "$work/control" |
  sed 's/^/control\t/' >"$work/drawn"
shuf -n "$datapath_count" --random-source=<(random_stream "$seed:datapath") "$work/datapath" |
  sed 's/^/datapath\t/' >>"$work/drawn"

last=$(awk -F'\t' '!/^#/ && $1 ~ /^M[0-9]+$/ { n = substr($1, 2) + 0; if (n > max) max = n } END { print max + 0 }' "$table")
drawn=0
while IFS=$'\t' read -r class file number ops; do
  text=$(sed -n "${number}p" "$file")
  read -r -a names <<<"$ops"
  name=$(printf '%s\n' "${names[@]}" | shuf -n 1 --random-source=<(random_stream "$seed:$file:$number"))
  total=$(occurrences "$text" "$name")
  nth=$(seq 0 $((total - 1)) | shuf -n 1 --random-source=<(random_stream "$seed:$file:$number:$name"))
  new=$(mutate "$text" "$name" "$nth")
  if [ "$new" = "$text" ]; then
    echo "draw: $file:$number operator $name left the line unchanged" >&2
    exit 1
  fi
  last=$((last + 1))
  unit=$(unit_of "$file")
  printf 'M%03d\t%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$last" "$file" "$number" "$unit" "$class" \
    "$text" "$new" "$(test_of "$unit")" >>"$table"
  drawn=$((drawn + 1))
done <"$work/drawn"

echo "draw: $drawn rows added to $table ($(wc -l <"$work/control") control and $(wc -l <"$work/datapath") datapath candidates)"
if [ "$drawn" -lt "$count" ]; then
  echo "draw: fewer candidates than requested" >&2
  exit 1
fi
