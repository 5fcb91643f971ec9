`verilator_config
// The brake benches compute cycle numbers in longint and register values in
// int unsigned and mix them on purpose (every value fits both): width
// warnings on the bench files only, never on the RTL.
lint_off -rule WIDTHEXPAND -file "*tests/brake/*"
lint_off -rule WIDTHTRUNC -file "*tests/brake/*"
