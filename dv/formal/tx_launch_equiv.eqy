[gold]
read_slang --ignore-assertions -U SYNTHESIS -G NUM_ENT=48 --top kh_tx_launch rtl/pkg/kh_pkg.sv rtl/tx/kh_tx_pkg.sv dv/formal/tx_launch_equiv_gold.sv
prep -top kh_tx_launch

[gate]
read_slang --ignore-assertions -U SYNTHESIS -G NUM_ENT=48 --top kh_tx_launch rtl/pkg/kh_pkg.sv rtl/tx/kh_tx_pkg.sv rtl/tx/kh_tx_launch.sv
prep -top kh_tx_launch

[collect *]
group *

[strategy sat]
use sat
depth 5
