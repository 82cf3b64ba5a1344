# Binary extension field arithmetic


class GF:
    def __init__(self, m=6, poly=0x43):
        self.m = m
        self.poly = poly
        self.size = 1 << m
        self.order = self.size - 1
        self.exp = [0] * (2 * self.order)
        self.log = [0] * self.size

        # Build the power and logarithm tables of alpha = 2
        value = 1
        for e in range(self.order):
            self.exp[e] = value
            self.log[value] = e
            value <<= 1
            if value & self.size:
                value ^= poly
        if value != 1:
            raise ValueError(f"polynomial {poly:#x} is not primitive")
        for e in range(self.order, 2 * self.order):
            self.exp[e] = self.exp[e - self.order]

    def add(self, a, b):
        return a ^ b

    def mul(self, a, b):
        if a == 0 or b == 0:
            return 0
        return self.exp[self.log[a] + self.log[b]]

    def inv(self, a):
        if a == 0:
            return 0
        return self.exp[(self.order - self.log[a]) % self.order]

    def div(self, a, b):
        return self.mul(a, self.inv(b))

    def pow(self, a, e):
        if e == 0:
            return 1
        if a == 0:
            return 0
        return self.exp[(self.log[a] * e) % self.order]

    def alpha_pow(self, e):
        return self.exp[e % self.order]

    def poly_eval(self, coefficients, x):
        """Evaluate sum coefficients[i] x^i."""
        result = 0
        for c in reversed(coefficients):
            result = self.mul(result, x) ^ c
        return result
