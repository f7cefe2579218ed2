#!/usr/bin/env python3
import hashlib
import pathlib
import re
import shlex
import sys

COMBO = "    always_comb begin\n        last_combo_seqnum__V = phk_node_protectlib_combo_update("
EDGE = re.compile(r"    always @\(clk[^)]*\) begin\n        (phk_node_protectlib_combo_ignore\()")
FINAL = "        handlep__V->final();\n        delete handlep__V;\n"
SCOPE = re.compile(r'(vlSymsp->name\(\),\s*")phk_node(?:\.|(?="))')
WRAPPER_HASH = re.compile(r"(localparam int protectlib_hash__V = 32'd)(\d+);")
LIBRARY_HASH = re.compile(r"(const int expected_hash__V = )(\d+)U;")


def sizes(listing):
    words = shlex.split(pathlib.Path(listing).read_text(), comments=True)
    return dict(word[2:].split("=") for word in words if word.startswith("-G"))


def patch(text, values):
    """Return the generated tile wrapper with its parameters back, or None if it has changed shape."""
    if "module phk_node (" not in text or COMBO not in text or not EDGE.search(text):
        return None

    # parameters the fabric passes, checked against the library
    header = "module phk_node #(\n" + ",\n".join(
        f"    parameter int unsigned {name} = {value}" for name, value in values.items()) + "\n) ("
    check = "".join(f"  if ({name} != {value}) begin : check_{name.lower()}\n"
                    f"    $error(\"phk_node library built for {name} = {value}\");\n  end\n"
                    for name, value in values.items())
    text = text.replace("module phk_node (", header, 1)

    # The combinational inputs are passed with the clocked ones at the rising edge rather than on
    # every change, because tiles feed each other and the generated form made the fabric one
    # combinational loop that evaluated every tile about nine times a cycle. No tile output
    # depends combinationally on an input, and rst_n still keeps an update of its own.
    # The clocked block keeps the other events Verilator lists for it, which differ between
    # builds (node_id alone at 8x8, also rst_n and the ingress inputs in the 4x4 coverage build).
    start = text.index(COMBO)
    end = text.index("    end\n", start) + len("    end\n")
    block = text[start:end]
    call = block[block.index("last_combo_seqnum__V"):block.rindex(");") + 2]
    first = EDGE.search(text).start(1)
    last = text.index(");", first) + 2
    text = text[:first] + "if (clk) " + call + text[last:]
    text = text[:start] + "    always @(rst_n) begin\n        " + call + "\n    end\n" + text[end:]

    return text[:text.rindex("endmodule")] + check + "endmodule\n"


def rename_scopes(model):
    """Make %m inside the library read as in a flat build, and return how many were changed.

    The library names its top scope after the module, so a RAM reads as
    gen_node[27].u_node.phk_node.u_router... and fault targets written as in the flat build
    would not match it.
    """
    count = 0
    for source in pathlib.Path(model).glob("*.cpp"):
        text, found = SCOPE.subn(r"\1", source.read_text())
        if found:
            source.write_text(text)
            count += found
    return count


def interface_hash(text):
    """Return a hash of the wrapper text with its own hash value left out."""
    digest = hashlib.sha256(WRAPPER_HASH.sub(r"\g<1>0;", text).encode()).hexdigest()
    return int(digest[:7], 16)


def set_hash(text, model):
    """Give the wrapper and the library a hash of the wrapper alone, or return None if not found.

    Verilator hashes the whole library, so a tile with the same ports but other logic would not
    load under the product wrapper. The mutant runner relies on relinking such a tile with the
    fabric objects built once, so the hash is taken over the wrapper, which holds every port
    and DPI call the fabric side compiles against.
    """
    value = interface_hash(text)
    text, found = WRAPPER_HASH.subn(rf"\g<1>{value};", text)
    if found != 1:
        return None
    source = pathlib.Path(model) / "phk_node.cpp"
    library, found = LIBRARY_HASH.subn(rf"\g<1>{value}U;", source.read_text())
    if found != 1:
        return None
    source.write_text(library)
    return text


def keep_models(model):
    """Leave each tile model allocated after its final process, and return False if none was found.

    The testbench writes the coverage data after every final block has run, and that data holds
    counters inside the tile models, so deleting them there makes the write crash.
    """
    source = pathlib.Path(model) / "phk_node.cpp"
    text = source.read_text()
    if FINAL not in text:
        return False
    source.write_text(text.replace(FINAL, "        handlep__V->final();\n"))
    return True


def main():
    if len(sys.argv) not in (3, 4):
        sys.exit("usage: tile_wrapper.py WRAPPER LISTING [MODEL_DIR]")
    wrapper = pathlib.Path(sys.argv[1])
    text = patch(wrapper.read_text(), sizes(sys.argv[2]))
    if text is None:
        sys.exit(f"{wrapper}: not the wrapper shape this script knows")
    if len(sys.argv) == 4:
        text = set_hash(text, sys.argv[3])
        if text is None:
            sys.exit(f"{wrapper}: hash value not the shape this script knows")
    wrapper.write_text(text)
    if len(sys.argv) == 4 and rename_scopes(sys.argv[3]) == 0:
        sys.exit(f"{sys.argv[3]}: no %m scope found to rename")
    if len(sys.argv) == 4 and not keep_models(sys.argv[3]):
        sys.exit(f"{sys.argv[3]}: final function not the shape this script knows")


if __name__ == "__main__":
    main()
