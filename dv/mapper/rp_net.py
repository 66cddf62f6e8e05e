import random

CELLS = 64
LATENTS = 16
ACC_BITS = 24
MULT_MAX = 4095
SHIFT_MAX = 31
WEIGHT_MIN = -32
WEIGHT_MAX = 31


class Layer:
    def __init__(self, kind, dims, weights, mult, shift, relu):
        self.kind = kind
        self.dims = tuple(dims)
        self.weights = list(weights)
        self.mult = list(mult)
        self.shift = list(shift)
        self.relu = list(relu)

    @property
    def inputs(self):
        if self.kind == "dense":
            return self.dims[0]
        in_ch, in_h, in_w, _ = self.dims
        return in_ch * in_h * in_w

    @property
    def outputs(self):
        if self.kind == "dense":
            return self.dims[1]
        _, in_h, in_w, out_ch = self.dims
        return out_ch * conv_out(in_h) * conv_out(in_w)

    @property
    def weight_count(self):
        if self.kind == "dense":
            return self.dims[0] * self.dims[1]
        in_ch, _, _, out_ch = self.dims
        return out_ch * in_ch * 9

    def weight(self, output, index):
        return self.weights[output * self.dims[0] + index]


class Network:
    def __init__(self, gain, mask, layers):
        self.gain = list(gain)
        self.mask = list(mask)
        self.layers = list(layers)

    def validate(self):
        if len(self.gain) != CELLS or len(self.mask) != CELLS:
            raise ValueError("gain and mask need 64 entries each")
        if any(not 0 <= g <= 255 for g in self.gain):
            raise ValueError("gain out of range")
        if any(m not in (0, 1) for m in self.mask):
            raise ValueError("mask must be 0 or 1")
        if not self.layers:
            raise ValueError("no layer")
        width = CELLS
        for number, layer in enumerate(self.layers):
            if layer.inputs != width:
                raise ValueError(f"layer {number} takes {layer.inputs} inputs, gets {width}")
            if len(layer.weights) != layer.weight_count:
                raise ValueError(f"layer {number} has {len(layer.weights)} weights")
            for values, name in ((layer.mult, "mult"), (layer.shift, "shift"), (layer.relu, "relu")):
                if len(values) != layer.outputs:
                    raise ValueError(f"layer {number} {name} needs {layer.outputs} values")
            if any(not WEIGHT_MIN <= w <= WEIGHT_MAX for w in layer.weights):
                raise ValueError(f"layer {number} weight out of range")
            if any(not 0 <= m <= MULT_MAX for m in layer.mult):
                raise ValueError(f"layer {number} mult out of range")
            if any(not 0 <= s <= SHIFT_MAX for s in layer.shift):
                raise ValueError(f"layer {number} shift out of range")
            if any(r not in (0, 1) for r in layer.relu):
                raise ValueError(f"layer {number} relu must be 0 or 1")
            if number < len(self.layers) - 1 and not all(layer.relu):
                raise ValueError(f"intermediate layer {number} needs relu 1")
            width = layer.outputs
        if width != LATENTS:
            raise ValueError(f"last layer has {width} outputs, not {LATENTS}")


def dense64_layer(network):
    """The one dense 64 -> 16 layer of a network, or None."""
    if len(network.layers) != 1 or network.layers[0].kind != "dense":
        return None
    layer = network.layers[0]
    return layer if layer.dims == (CELLS, LATENTS) else None


def conv_out(size):
    return (size - 1) // 2 + 1


# PARSE AND WRITE

def parse(text):
    tokens = []
    for line in text.splitlines():
        if line.lstrip().startswith("#"):
            continue
        tokens.extend(line.split())
    position = 0

    def take(count):
        nonlocal position
        if position + count > len(tokens):
            raise ValueError("network description ends early")
        chunk = tokens[position:position + count]
        position += count
        return [int(t) for t in chunk]

    def expect(key):
        nonlocal position
        if position >= len(tokens) or tokens[position] != key:
            found = tokens[position] if position < len(tokens) else "end of file"
            raise ValueError(f"expected '{key}', found '{found}'")
        position += 1

    expect("gain")
    gain = take(CELLS)
    expect("mask")
    mask = take(CELLS)
    layers = []
    while position < len(tokens):
        expect("layer")
        kind = tokens[position]
        position += 1
        if kind == "dense":
            dims = take(2)
        elif kind == "conv3x3s2":
            dims = take(4)
        else:
            raise ValueError(f"unknown layer kind '{kind}'")
        shell = Layer(kind, dims, [], [], [], [])
        expect("weights")
        weights = take(shell.weight_count)
        expect("mult")
        mult = take(shell.outputs)
        expect("shift")
        shift = take(shell.outputs)
        expect("relu")
        relu = take(shell.outputs)
        layers.append(Layer(kind, dims, weights, mult, shift, relu))
    network = Network(gain, mask, layers)
    network.validate()
    return network


def read(path):
    with open(path) as handle:
        return parse(handle.read())


def _rows(values, per_row):
    return "\n".join(" ".join(str(v) for v in values[i:i + per_row])
                     for i in range(0, len(values), per_row))


def format_network(network, header=None):
    lines = []
    if header:
        lines.extend(f"# {line}" for line in header)
    lines.append("gain\n" + _rows(network.gain, 16))
    lines.append("mask\n" + _rows(network.mask, 16))
    for layer in network.layers:
        lines.append("layer " + layer.kind + " " + " ".join(str(d) for d in layer.dims))
        lines.append("weights\n" + _rows(layer.weights, 16))
        lines.append("mult\n" + _rows(layer.mult, 16))
        lines.append("shift\n" + _rows(layer.shift, 16))
        lines.append("relu\n" + _rows(layer.relu, 16))
    return "\n".join(lines) + "\n"


def write(network, path, header=None):
    with open(path, "w") as handle:
        handle.write(format_network(network, header))


# INTEGER EVALUATION

def wrap_acc(value):
    value &= (1 << ACC_BITS) - 1
    return value - (1 << ACC_BITS) if value >> (ACC_BITS - 1) else value


def round_shift(value, shift):
    """round_half_even(value / 2**shift) for an integer value."""
    if shift == 0:
        return value
    quotient = value >> shift
    remainder = value - (quotient << shift)
    half = 1 << (shift - 1)
    if remainder > half or (remainder == half and quotient & 1):
        quotient += 1
    return quotient


def requantize(acc, mult, shift, relu):
    y = round_shift(acc * mult, shift)
    if relu:
        return min(255, max(0, y))
    return min(127, max(-128, y))


def activations(network, cells):
    result = []
    for cell, gain, masked in zip(cells, network.gain, network.mask):
        result.append(0 if masked else min(255, (cell * gain + 128) >> 8))
    return result


def layer_sums(layer, inputs):
    if layer.kind == "dense":
        count = layer.dims[0]
        return [wrap_acc(sum(a * w for a, w in zip(inputs, layer.weights[o * count:(o + 1) * count])))
                for o in range(layer.dims[1])]
    in_ch, in_h, in_w, out_ch = layer.dims
    out_h, out_w = conv_out(in_h), conv_out(in_w)
    sums = []
    for oc in range(out_ch):
        for oy in range(out_h):
            for ox in range(out_w):
                acc = 0
                for ic in range(in_ch):
                    for ky in range(3):
                        y = 2 * oy - 1 + ky
                        if not 0 <= y < in_h:
                            continue
                        for kx in range(3):
                            x = 2 * ox - 1 + kx
                            if not 0 <= x < in_w:
                                continue
                            weight = layer.weights[((oc * in_ch + ic) * 3 + ky) * 3 + kx]
                            acc += inputs[(ic * in_h + y) * in_w + x] * weight
                sums.append(wrap_acc(acc))
    return sums


def evaluate(network, cells, trace=False):
    """Latents of one frame as signed (relu 0) or unsigned (relu 1) integers."""
    values = activations(network, cells)
    stages = [values]
    for layer in network.layers:
        sums = layer_sums(layer, values)
        values = [requantize(a, m, s, r) for a, m, s, r in zip(sums, layer.mult, layer.shift, layer.relu)]
        stages.append(sums)
        stages.append(values)
    return stages if trace else values


def latent_bytes(network, cells):
    return [v & 0xFF for v in evaluate(network, cells)]


# SEEDED GENERATION

def random_cells(rng):
    return [rng.randrange(1024) for _ in range(CELLS)]


def random_front_end(rng, masked=3):
    gain = [rng.randrange(48, 81) for _ in range(CELLS)]
    mask = [0] * CELLS
    for cell in rng.sample(range(CELLS), masked):
        mask[cell] = 1
    return gain, mask


def scale_for(peak, target=230):
    """Largest-shift (mult, shift) with mult / 2**shift close to target / peak."""
    if peak <= 0:
        return 1, 0
    ratio = target / peak
    for shift in range(SHIFT_MAX, -1, -1):
        mult = round(ratio * (1 << shift))
        if 1 <= mult <= MULT_MAX:
            return mult, shift
    return MULT_MAX, 0


def fit_scales(network, layer_index, rng, samples=200):
    """Choose mult and shift of one layer from its sums over random frames."""
    layer = network.layers[layer_index]
    per_output = [[] for _ in range(layer.outputs)]
    for _ in range(samples):
        stages = evaluate(network, random_cells(rng), trace=True)
        for o, value in enumerate(stages[1 + 2 * layer_index][0:layer.outputs]):
            per_output[o].append(value)
    for o, values in enumerate(per_output):
        values.sort()
        if layer.relu[o]:
            peak = values[int(0.98 * (len(values) - 1))]
        else:
            peak = max(abs(values[int(0.01 * (len(values) - 1))]), abs(values[int(0.99 * (len(values) - 1))]))
            peak *= 230 / 120
        layer.mult[o], layer.shift[o] = scale_for(peak)


def fitted_dense64(gain, mask, weights, rng, unscaled=()):
    """Network of one dense 64 -> 16 layer with ReLU, scaled by fit_scales but for the
    outputs in unscaled, which keep their sums."""
    layer = Layer("dense", (CELLS, LATENTS), weights, [1] * LATENTS, [0] * LATENTS, [1] * LATENTS)
    network = Network(gain, mask, [layer])
    fit_scales(network, 0, rng)
    for output in unscaled:
        layer.mult[output], layer.shift[output] = 1, 0
    network.validate()
    return network


def random_dense(inputs, outputs, rng, low=WEIGHT_MIN, high=WEIGHT_MAX, relu=1):
    weights = [rng.randint(low, high) for _ in range(inputs * outputs)]
    return Layer("dense", (inputs, outputs), weights, [1] * outputs, [0] * outputs, [relu] * outputs)


def random_conv(in_ch, in_h, in_w, out_ch, rng, low=-16, high=31):
    weights = [rng.randint(low, high) for _ in range(out_ch * in_ch * 9)]
    outputs = out_ch * conv_out(in_h) * conv_out(in_w)
    return Layer("conv3x3s2", (in_ch, in_h, in_w, out_ch), weights,
                 [1] * outputs, [0] * outputs, [1] * outputs)


def generate_dense64(seed):
    """dense 64 -> 16 with weights biased positive, so most latents clear the ReLU."""
    rng = random.Random(seed)
    gain, mask = random_front_end(rng)
    network = Network(gain, mask, [random_dense(CELLS, LATENTS, rng, low=-20, high=31)])
    fit_scales(network, 0, rng)
    network.validate()
    return network


def generate_refnet(seed):
    rng = random.Random(seed)
    gain, mask = random_front_end(rng)
    conv = random_conv(1, 8, 8, 8, rng)
    network = Network(gain, mask, [conv, random_dense(conv.outputs, LATENTS, rng, low=-20, high=31)])
    fit_scales(network, 0, rng)
    fit_scales(network, 1, rng)
    network.validate()
    return network
