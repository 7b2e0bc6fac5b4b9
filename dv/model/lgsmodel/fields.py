def get(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def put(lsb, width, field):
    if field < 0 or field >> width:
        raise ValueError("field value %#x does not fit in %d bits" % (field, width))
    return field << lsb


class Layout:
    """Named bit fields of a packed entry; fields are (name, lsb, width)."""

    def __init__(self, *fields):
        self.fields = fields
        self.width = max(lsb + width for _, lsb, width in fields)

    def pack(self, **values):
        names = {name for name, _, _ in self.fields}
        unknown = set(values) - names
        if unknown:
            raise KeyError("unknown fields %s" % sorted(unknown))
        entry = 0
        for name, lsb, width in self.fields:
            entry |= put(lsb, width, int(values.get(name, 0)))
        return entry

    def unpack(self, entry):
        return {name: get(entry, lsb, width) for name, lsb, width in self.fields}
