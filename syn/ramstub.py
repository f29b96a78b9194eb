import re
import sys
from pathlib import Path

# black-box rams get a liberty stub with the fakeregfile_128x64 timing:
# 218 ps clock to read data, 50 ps setup and hold on every input
run = Path(sys.argv[1])
shapes = set()
for line in (run / "ram_shapes.txt").read_text().splitlines():
    if line.strip():
        name, instance, depth, width, addr = line.split()
        shapes.add((name, int(addr), int(depth), int(width)))


def constraint(kind):
    return f"""        timing() {{
          related_pin : "clk";
          timing_type : {kind}_rising;
          rise_constraint(scalar) {{ values("50"); }}
          fall_constraint(scalar) {{ values("50"); }}
        }}"""


def input_pin(name, width):
    body = f"""        direction : input;
        capacitance : 1.0;
{constraint('setup')}
{constraint('hold')}"""
    if width == 1:
        return f"      pin({name}) {{\n{body}\n      }}"
    return f"      bus({name}) {{\n        bus_type : bus{width};\n{body}\n      }}"


libs = []
for name, addr, depth, width in sorted(shapes):
    buses = sorted({addr, width})
    types = "\n".join(
        f"  type(bus{w}) {{ base_type : array; data_type : bit; bit_width : {w}; bit_from : {w - 1}; bit_to : 0; downto : true; }}"
        for w in buses if w > 1)
    out_body = """        direction : output;
        timing() {
          related_pin : "clk";
          timing_type : rising_edge;
          cell_rise(scalar) { values("218"); }
          cell_fall(scalar) { values("218"); }
          rise_transition(scalar) { values("20"); }
          fall_transition(scalar) { values("20"); }
        }"""
    out_pin = (f"      bus(rd_data) {{\n        bus_type : bus{width};\n{out_body}\n      }}" if width > 1
               else f"      pin(rd_data) {{\n{out_body}\n      }}")
    lib = f"""library({name}) {{
  delay_model : table_lookup;
  time_unit : "1ps";
  voltage_unit : "1V";
  current_unit : "1mA";
  capacitive_load_unit(1, ff);
  pulling_resistance_unit : "1kohm";
  nom_process : 1;
  nom_temperature : 100;
  nom_voltage : 0.63;
{types}
  cell({name}) {{
      area : 0;
      pin(clk) {{
        direction : input;
        capacitance : 1.0;
        clock : true;
      }}
{input_pin('wr_en', 1)}
{input_pin('rd_en', 1)}
{input_pin('wr_addr', addr)}
{input_pin('rd_addr', addr)}
{input_pin('wr_data', width)}
{out_pin}
  }}
}}
"""
    path = run / f"{name}.lib"
    path.write_text(lib)
    libs.append(str(path))
(run / "ram_libs.txt").write_text(" ".join(libs) + "\n")
print(f"ramstub: {len(shapes)} rams: " + " ".join(f"{n} {d}x{w}" for n, a, d, w in sorted(shapes)))
